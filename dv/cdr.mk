# =============================================================================
# cdr.mk : CDR acquisition sweep on the reference model, outside make ci
# =============================================================================

.PHONY: cdr-sweep

CDR_DIR   := build/cdr
CDR_CASE  := dv/tests/cases/chan_20db_coef.txt
CDR_MODEL := $(wildcard dv/model/gbk_ref*.c) dv/model/gbk_chan.c

# Runs: name, then the options of the sweep program, comma separated. The
# reset coefficient set is the one in force after reset, the case set is the
# starting set that software commits before it enables the loop. The case
# set also runs without skew, where the detector has a stronger false point.
CDR_RUNS := \
  s128_reset:-S,128 \
  s16_reset:-S,16 \
  s128_case:-S,128,-C,$(CDR_CASE) \
  s16_case:-S,16,-C,$(CDR_CASE) \
  s128_case_noskew:-S,128,-k,0,-C,$(CDR_CASE) \
  s16_case_noskew:-S,16,-k,0,-C,$(CDR_CASE)

# Two runs at a time. Every run goes ahead, and the target fails if any
# start of any run missed the lock budget.
cdr-sweep:
	@mkdir -p $(CDR_DIR)
	gcc -std=c99 -D_DEFAULT_SOURCE -O2 -Wall -Idv/model -o $(CDR_DIR)/gbk_cdr_sweep \
	  dv/model/gbk_cdr_sweep.c $(CDR_MODEL) -lm
	@rc=0; for run in $(CDR_RUNS); do echo $$run; done | xargs -P 2 -I{} sh -c '\
	  run={}; name=$${run%%:*}; options=$$(echo $${run#*:} | tr "," " "); \
	  $(CDR_DIR)/gbk_cdr_sweep $$options > $(CDR_DIR)/sweep_$$name.txt' || rc=1; \
	for run in $(CDR_RUNS); do name=$${run%%:*}; \
	  echo "==== $$name"; grep -v " ppm: worst lock" $(CDR_DIR)/sweep_$$name.txt; \
	done; exit $$rc

# -----------------------------------------------------------------------------
# Acquisitions at 128 symbols left out of make test
# -----------------------------------------------------------------------------
.PHONY: cdr-acquire

CDR_ACQ_LIST    := dv/tests/cdr_acquire.txt
CDR_ACQ_JOBS    ?= 2
CDR_ACQ_TIMEOUT ?= 3600

cdr-acquire:
	@mkdir -p $(CDR_DIR)/acquire
	@rc=0; $(PYTHON) dv/run_tests.py --sim "$(SIM)" --list $(CDR_ACQ_LIST) \
	  --timeout $(CDR_ACQ_TIMEOUT) --jobs $(CDR_ACQ_JOBS) --logdir $(CDR_DIR)/acquire || rc=1; \
	grep -H -e '^cdr: .*locked after' -e '^cdr: .*no lock' -e '^cdr: [0-9]* acquisitions' \
	  -e '^TEST' $(CDR_DIR)/acquire/*.log | sed 's|^$(CDR_DIR)/acquire/||'; exit $$rc

# -----------------------------------------------------------------------------
# Lock held for 200,000 cycles at +-300 ppm, 128 symbols
# -----------------------------------------------------------------------------
.PHONY: cdr-lock-hold

CDR_HOLD_LIST    := dv/tests/cdr_lock_hold.txt
CDR_HOLD_TIMEOUT ?= 7200

cdr-lock-hold:
	@mkdir -p $(CDR_DIR)/lock_hold
	@rc=0; $(PYTHON) dv/run_tests.py --sim "$(SIM)" --list $(CDR_HOLD_LIST) \
	  --timeout $(CDR_HOLD_TIMEOUT) --jobs 2 --logdir $(CDR_DIR)/lock_hold || rc=1; \
	grep -H -e '^cdr: .*LOCKED read' -e '^cdr: lock held' -e '^TEST' \
	  $(CDR_DIR)/lock_hold/*.log | sed 's|^$(CDR_DIR)/lock_hold/||'; exit $$rc
