# =============================================================================
# bringup.mk : bring-up runs at 128 symbols, outside make ci
# =============================================================================

.PHONY: bringup

BRINGUP_DIR     := build/bringup
BRINGUP_LIST    := dv/tests/bringup.txt
BRINGUP_JOBS    ?= 2
BRINGUP_TIMEOUT ?= 1800

# Every run goes ahead, the phase and error figures of all of them are
# gathered, and the target fails if any run failed outside the known issues
bringup:
	@mkdir -p $(BRINGUP_DIR)
	@rc=0; $(PYTHON) dv/run_tests.py --sim "$(SIM)" --list $(BRINGUP_LIST) \
	  --timeout $(BRINGUP_TIMEOUT) --jobs $(BRINGUP_JOBS) --logdir $(BRINGUP_DIR) || rc=1; \
	grep -H -e '^bringup: phase' -e '^bringup: START to DONE' -e '^residual after' \
	  -e '^bringup: PRBS checker' -e '^bringup: words clear' -e '^cdr: phase window' \
	  -e '^bringup: [0-9]* phase windows' -e '^TEST' $(BRINGUP_DIR)/*.log \
	  | sed 's|^$(BRINGUP_DIR)/||' | tee $(BRINGUP_DIR)/figures.txt; exit $$rc
