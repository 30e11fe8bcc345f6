# =============================================================================
# cal.mk : calibration residual runs, outside make ci
# =============================================================================

.PHONY: cal-residual

CAL_DIR     := build/cal
CAL_LIST    := dv/tests/cal_residual.txt
CAL_JOBS    ?= 2
CAL_TIMEOUT ?= 2400

# Every run goes ahead, the figures of all of them are gathered, and the
# target fails if any run missed a target or did not finish
cal-residual:
	@mkdir -p $(CAL_DIR)
	@rc=0; $(PYTHON) dv/run_tests.py --sim "$(SIM)" --list $(CAL_LIST) \
	  --timeout $(CAL_TIMEOUT) --jobs $(CAL_JOBS) --logdir $(CAL_DIR) || rc=1; \
	grep -H -e '^residual after' -e '^cal: long_run:' -e '^cal: late_lock:' $(CAL_DIR)/*.log \
	  | sed 's|^$(CAL_DIR)/||' \
	  | tee $(CAL_DIR)/residual.txt; exit $$rc
