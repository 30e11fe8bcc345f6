# =============================================================================
# seqsweep.mk : phase lengths of bring-ups from the ends of the error ranges
# =============================================================================
# Included by the Makefile at the repo root, and run from there.

.PHONY: seq-sweep

SEQ_SWEEP_DIR     := build/seq_sweep
SEQ_SWEEP_LIST    := dv/tests/seq_sweep.txt
SEQ_SWEEP_JOBS    ?= 2
SEQ_SWEEP_TIMEOUT ?= 1800
SEQ_SWEEP_TESTS   ?= .

# Every run goes ahead, and the longest length of each phase over the runs
# that reported it is listed with the number of runs in which it timed out.
# The target fails if any phase timed out or a run did not reach DONE.
seq-sweep:
	@mkdir -p $(SEQ_SWEEP_DIR)
	@$(PYTHON) dv/run_tests.py --sim "$(SIM)" --list $(SEQ_SWEEP_LIST) --tests '$(SEQ_SWEEP_TESTS)' \
	  --timeout $(SEQ_SWEEP_TIMEOUT) --jobs $(SEQ_SWEEP_JOBS) --logdir $(SEQ_SWEEP_DIR) || true
	@grep -H -e '^bringup: phase [0-9] ' -e '^bringup: START to DONE' -e '^bringup: STATUS.3' \
	  $(SEQ_SWEEP_DIR)/*.log | sed 's|^$(SEQ_SWEEP_DIR)/||' > $(SEQ_SWEEP_DIR)/phases.txt
	@awk -v logs=$$(ls $(SEQ_SWEEP_DIR)/*.log | wc -l) '/bringup: phase [0-9] / { \
	    split($$0, field, "bringup: phase "); text = field[2]; sub(/ cycles,.*/, "", text); \
	    count = split(text, word, " "); phase = word[1]; cycles = word[count] + 0; \
	    name[phase] = word[2]; for (w = 3; w < count; w++) name[phase] = name[phase] "_" word[w]; \
	    runs[phase]++; if (cycles > longest[phase]) { longest[phase] = cycles; split($$1, file, ":"); at[phase] = file[1] } \
	    if ($$0 ~ /timed out/) late[phase]++ } \
	  /bringup: START to DONE/ { done++ } \
	  END { printf "%-6s %-9s %5s %8s %10s  %s\n", "phase", "name", "runs", "longest", "timed out", "run"; \
	    for (p = 0; p < 7; p++) printf "%-6d %-9s %5d %8d %10d  %s\n", p, name[p], runs[p], longest[p], late[p], at[p]; \
	    printf "%d of %d runs reached DONE\n", done, logs; bad = done < logs; \
	    for (p = 0; p < 7; p++) bad += late[p]; exit bad > 0 }' \
	  $(SEQ_SWEEP_DIR)/phases.txt > $(SEQ_SWEEP_DIR)/longest.txt; \
	  rc=$$?; cat $(SEQ_SWEEP_DIR)/longest.txt; exit $$rc
