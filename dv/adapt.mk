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
# slicer SNR is taken at the channel's own noise, the BER at 1.4 LSB, at
# which the float twin makes over 200 errors in 1e7 symbols and the CDR
# keeps its lock (at 1.5 LSB the reset lock detector lets go). Only the runs
# with adaptation running and the loop closed decide the target. The runs
# with adaptation stopped (-e) and with the PI code held at the float twin's
# code (-o) are reported beside them.
ADAPT_RUNS := \
  snr_n05:-w,0.5 \
  ber_n14:-w,1.4,-b
ADAPT_REPORTS := \
  snr_n05_stopped:-w,0.5,-e \
  ber_n14_stopped:-w,1.4,-b,-e \
  snr_n05_open:-w,0.5,-o \
  ber_n14_open:-w,1.4,-b,-o

adapt-snr:
	@mkdir -p $(ADAPT_DIR)
	gcc -std=c99 -O2 -Wall -Idv/model -o $(ADAPT_DIR)/gbk_adapt_snr \
	  dv/model/gbk_adapt_snr.c $(ADAPT_MODEL) -lm
	@start=$$(date +%s); rc=0; \
	for batch in "$(ADAPT_RUNS)" "$(wordlist 1,2,$(ADAPT_REPORTS))" \
	             "$(wordlist 3,4,$(ADAPT_REPORTS))"; do \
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

# -----------------------------------------------------------------------------
# Locked CDR with every loop adapting, eight windows at each offset, symbol
# errors against the float twin
# -----------------------------------------------------------------------------
.PHONY: adapt-cdr-hold

ADAPT_CDR_LIST    := dv/tests/adapt_cdr_hold.txt
ADAPT_CDR_TIMEOUT ?= 1800

adapt-cdr-hold:
	@mkdir -p $(ADAPT_DIR)
	@rc=0; $(PYTHON) dv/run_tests.py --sim "$(SIM)" --list $(ADAPT_CDR_LIST) \
	  --timeout $(ADAPT_CDR_TIMEOUT) --jobs 2 --logdir $(ADAPT_DIR) || rc=1; \
	grep -H 'rms phase error\|locked cycles\|symbol errors' $(ADAPT_DIR)/gbk_tb_adapt_cdr_hold_*.log \
	  | sed 's|^$(ADAPT_DIR)/||' | tee $(ADAPT_DIR)/cdr_hold.txt; exit $$rc
