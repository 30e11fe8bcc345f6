# =============================================================================
# adapt.mk : adapted receiver against the float twin, outside make ci
# =============================================================================

.PHONY: adapt-snr

ADAPT_DIR     := build/adapt
ADAPT_SYMBOLS ?= 1e7
ADAPT_MODEL   := $(wildcard dv/model/gbk_ref*.c) dv/model/gbk_chan.c dv/model/gbk_float.c \
                 dv/model/gbk_meas.c

# Runs: name, then the options of the measurement program, comma separated.
# Adaptation runs with the reset gear, bursts and holds through the whole
# run, and the CDR loop is closed halfway through the adaptation cycles. The
# slicer SNR is taken at the channel's own noise, the BER at a noise at which
# the float twin makes well over 100 errors in 1e7 symbols. Only the runs
# with adaptation running decide the target; the runs with adaptation
# stopped (-e) are reported beside them.
ADAPT_RUNS := \
  snr_n05:-w,0.5 \
  ber_n15:-w,1.5,-b
ADAPT_REPORTS := \
  snr_n05_stopped:-w,0.5,-e \
  ber_n15_stopped:-w,1.5,-b,-e

adapt-snr:
	@mkdir -p $(ADAPT_DIR)
	gcc -std=c99 -O2 -Wall -Idv/model -o $(ADAPT_DIR)/gbk_adapt_snr \
	  dv/model/gbk_adapt_snr.c $(ADAPT_MODEL) -lm
	@start=$$(date +%s); rc=0; \
	for batch in "$(ADAPT_RUNS)" "$(ADAPT_REPORTS)"; do \
	  for run in $$batch; do \
	    name=$${run%%:*}; options=$$(echo $${run#*:} | tr ',' ' '); \
	    ( $(ADAPT_DIR)/gbk_adapt_snr -n $(ADAPT_SYMBOLS) $$options > $(ADAPT_DIR)/adapt_$$name.txt; \
	      echo $$? > $(ADAPT_DIR)/adapt_$$name.rc ) & \
	  done; wait; \
	done; \
	for run in $(ADAPT_RUNS) $(ADAPT_REPORTS); do \
	  name=$${run%%:*}; \
	  echo "==== $$name: gbk_adapt_snr -n $(ADAPT_SYMBOLS) $$(echo $${run#*:} | tr ',' ' ')"; \
	  cat $(ADAPT_DIR)/adapt_$$name.txt; \
	done; \
	for run in $(ADAPT_RUNS); do \
	  name=$${run%%:*}; \
	  [ "$$(cat $(ADAPT_DIR)/adapt_$$name.rc)" = 0 ] || { echo "adapt-snr: $$name missed"; rc=1; }; \
	done; \
	echo "adapt-snr: $$(( $$(date +%s) - start )) s"; exit $$rc
