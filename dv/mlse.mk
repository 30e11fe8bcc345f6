# =============================================================================
# mlse.mk : long MLSE error-rate measurements, outside make ci
# =============================================================================

.PHONY: mlse-ber mlse-window-short

MLSE_DIR     := build/mlse
MLSE_SYMBOLS ?= 1e7
MLSE_MODEL   := $(filter-out dv/model/gbk_link.c,$(wildcard dv/model/gbk_ref*.c)) \
                dv/model/gbk_chan.c dv/model/gbk_float.c dv/model/gbk_float_mlse.c \
                dv/model/gbk_meas.c
MLSE_PR1     := -a,18,-j,0,-f,dv/tests/cases

# Runs: name, then the options of the measurement program, comma separated. The 20 dB channel
# takes the twin's MMSE taps, the 1 + alpha D channels a unit main tap.
MLSE_RUNS := \
  20db:-w,1.6 \
  pr1_a03_n20:-w,2.0,-A,0.3,$(MLSE_PR1)/pulse_pr1_a03.txt \
  pr1_a05_n18:-w,1.8,-A,0.5,$(MLSE_PR1)/pulse_pr1_a05.txt \
  pr1_a05_n20:-w,2.0,-A,0.5,$(MLSE_PR1)/pulse_pr1_a05.txt

# Every run goes ahead, and the target fails if any of them missed a limit
# or saw fewer than 100 floating-point MLSE errors
mlse-ber:
	@mkdir -p $(MLSE_DIR)
	gcc -std=c99 -O2 -Wall -Idv/model -o $(MLSE_DIR)/gbk_mlse_ber \
	  dv/model/gbk_mlse_ber.c $(MLSE_MODEL) -lm
	@rc=0; for run in $(MLSE_RUNS); do \
	  name=$${run%%:*}; options=$$(echo $${run#*:} | tr ',' ' '); \
	  echo "==== $$name: gbk_mlse_ber -n $(MLSE_SYMBOLS) $$options"; \
	  $(MLSE_DIR)/gbk_mlse_ber -n $(MLSE_SYMBOLS) $$options > $(MLSE_DIR)/ber_$$name.txt \
	    || rc=1; \
	  cat $(MLSE_DIR)/ber_$$name.txt; \
	done; exit $$rc

# The model with warm-up and traceback cut to 2, 4 and 8 symbols, at alpha 0.5
# and 2.0 LSB over 10^6 symbols. A measurement only: these runs are expected
# to show truncation, and their exit status is not checked.
MLSE_SHORT := 2 4 8

mlse-window-short:
	@mkdir -p $(MLSE_DIR)
	@for span in $(MLSE_SHORT); do \
	  gcc -std=c99 -O2 -Wall -Idv/model -DGBK_MLSE_WARMUP=$$span -DGBK_MLSE_TAIL=$$span \
	    -o $(MLSE_DIR)/gbk_mlse_ber_w$$span dv/model/gbk_mlse_ber.c $(MLSE_MODEL) -lm || exit 1; \
	  echo "==== warm-up and traceback of $$span symbols"; \
	  $(MLSE_DIR)/gbk_mlse_ber_w$$span -n 1e6 -w 2.0 -A 0.5 -a 18 -j 0 -f dv/tests/cases/pulse_pr1_a05.txt \
	    > $(MLSE_DIR)/short_w$$span.txt; \
	  grep -E 'differ|tied' $(MLSE_DIR)/short_w$$span.txt || exit 1; \
	done
