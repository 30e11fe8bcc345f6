# =============================================================================
# adapt.mk : adapted receiver against the float twin, outside make ci
# =============================================================================

.PHONY: adapt-snr

ADAPT_DIR     := build/adapt
ADAPT_SYMBOLS ?= 1e7
ADAPT_MODEL   := $(wildcard dv/model/gbk_ref*.c) dv/model/gbk_chan.c dv/model/gbk_float.c \
                 dv/model/gbk_meas.c

# Runs: name, then the options of the measurement program, comma separated.
# The slicer SNR is taken at the channel's own noise, the BER at a noise at
# which the float twin makes well over 100 errors in 1e7 symbols. Each is
# measured with adaptation running and with adaptation stopped (-e).
ADAPT_RUNS := \
  snr_n05:-w,0.5 \
  snr_n05_stopped:-w,0.5,-e \
  ber_n15:-w,1.5,-b \
  ber_n15_stopped:-w,1.5,-b,-e

# Every run goes ahead, and the target fails if any of them missed a limit
adapt-snr:
	@mkdir -p $(ADAPT_DIR)
	gcc -std=c99 -O2 -Wall -Idv/model -o $(ADAPT_DIR)/gbk_adapt_snr \
	  dv/model/gbk_adapt_snr.c $(ADAPT_MODEL) -lm
	@rc=0; for run in $(ADAPT_RUNS); do \
	  name=$${run%%:*}; options=$$(echo $${run#*:} | tr ',' ' '); \
	  echo "==== $$name: gbk_adapt_snr -n $(ADAPT_SYMBOLS) $$options"; \
	  $(ADAPT_DIR)/gbk_adapt_snr -n $(ADAPT_SYMBOLS) $$options > $(ADAPT_DIR)/adapt_$$name.txt \
	    || rc=1; \
	  cat $(ADAPT_DIR)/adapt_$$name.txt; \
	done; exit $$rc
