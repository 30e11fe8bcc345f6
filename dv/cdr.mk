# =============================================================================
# cdr.mk : CDR acquisition sweep on the reference model, outside make ci
# =============================================================================

.PHONY: cdr-sweep

CDR_DIR   := build/cdr
CDR_CASE  := dv/tests/cases/chan_20db_coef.txt
CDR_MODEL := $(wildcard dv/model/gbk_ref*.c) dv/model/gbk_chan.c
CDR_STUDY := dv/model/gbk_cdr_study.c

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
	  dv/model/gbk_cdr_sweep.c $(CDR_STUDY) $(CDR_MODEL) -lm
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

CDR_LOCK_LIST    := dv/tests/cdr_lock_hold.txt
CDR_LOCK_TIMEOUT ?= 7200

cdr-lock-hold:
	@mkdir -p $(CDR_DIR)/lock_hold
	@rc=0; $(PYTHON) dv/run_tests.py --sim "$(SIM)" --list $(CDR_LOCK_LIST) \
	  --timeout $(CDR_LOCK_TIMEOUT) --jobs 2 --logdir $(CDR_DIR)/lock_hold || rc=1; \
	grep -H -e '^cdr: .*LOCKED read' -e '^cdr: lock held' -e '^TEST' \
	  $(CDR_DIR)/lock_hold/*.log | sed 's|^$(CDR_DIR)/lock_hold/||'; exit $$rc

# -----------------------------------------------------------------------------
# Locked CDR with adaptation running, on the reference model
# -----------------------------------------------------------------------------
.PHONY: cdr-hold-study

CDR_HOLD_JOBS ?= 3

# Runs: name, then the options of the study program, comma separated. Each
# point runs with ACQ_UPDATES at the reset value of 0 and at the previous
# reset value of 256, written just before adaptation starts so that the
# figures do not depend on the model's own reset table. The runs at +-300 ppm
# and 128 symbols add the windows after a soft reset and after a forced loss
# of lock. Only the runs at 0 decide the target.
CDR_HOLD_RUNS := \
  s128_p300_acq0:-S,128,-p,300,-E,-w,394=0 \
  s128_m300_acq0:-S,128,-p,-300,-E,-w,394=0 \
  s128_0_acq0:-S,128,-p,0,-w,394=0 \
  s16_p300_acq0:-S,16,-p,300,-w,394=0 \
  s16_m300_acq0:-S,16,-p,-300,-w,394=0 \
  s16_0_acq0:-S,16,-p,0,-w,394=0
CDR_HOLD_REPORTS := \
  s128_p300_acq256:-S,128,-p,300,-E,-w,394=100 \
  s128_m300_acq256:-S,128,-p,-300,-E,-w,394=100 \
  s128_0_acq256:-S,128,-p,0,-w,394=100 \
  s16_p300_acq256:-S,16,-p,300,-w,394=100 \
  s16_m300_acq256:-S,16,-p,-300,-w,394=100 \
  s16_0_acq256:-S,16,-p,0,-w,394=100

cdr-hold-study:
	@mkdir -p $(CDR_DIR)
	gcc -std=c99 -D_DEFAULT_SOURCE -O2 -Wall -Idv/model -o $(CDR_DIR)/gbk_cdr_hold \
	  dv/model/gbk_cdr_hold.c $(CDR_STUDY) $(CDR_MODEL) -lm
	@for run in $(CDR_HOLD_RUNS) $(CDR_HOLD_REPORTS); do echo $$run; done | \
	  xargs -P $(CDR_HOLD_JOBS) -I{} sh -c '\
	  run={}; name=$${run%%:*}; options=$$(echo $${run#*:} | tr "," " "); \
	  $(CDR_DIR)/gbk_cdr_hold $$options > $(CDR_DIR)/hold_$$name.txt; \
	  echo $$? > $(CDR_DIR)/hold_$$name.rc'
	@rc=0; for run in $(CDR_HOLD_RUNS) $(CDR_HOLD_REPORTS); do name=$${run%%:*}; \
	  echo "==== $$name"; grep -e '^lock point' -e '^window' -e '^after' -e '^relocked' -e '^FAIL' $(CDR_DIR)/hold_$$name.txt; \
	done; \
	for run in $(CDR_HOLD_RUNS); do name=$${run%%:*}; \
	  [ "$$(cat $(CDR_DIR)/hold_$$name.rc)" = 0 ] || { echo "cdr-hold-study: $$name missed"; rc=1; }; \
	done; exit $$rc
