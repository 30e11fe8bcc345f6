# =============================================================================
# Makefile : build and check targets of Grosbeak-RXDSP
# =============================================================================
#   make lint | elab | test [TESTS=pattern] | mutants | coverage | synth | link | ci | clean
# Tool command lines live in tools/tools.mk, tools and steps in tools/README.rst.

.DEFAULT_GOAL := ci
include tools/tools.mk
# Verilator, coverage, proof and long-measurement steps (dv/*.mk, formal/formal.mk)
include $(wildcard dv/*.mk formal/formal.mk)

.PHONY: ci clean link

# lint, elab, test, mutants, formal and coverage; all run, and any failure
# fails ci. The proofs and the whole of coverage (its Verilator builds, then
# its tests) run in the background from the start on every core, beside the
# other stages. The builds are the longest chain, and with half the cores
# they left four idle once the mutants were done. Each stage's wall-clock
# time goes to build/ci/times.txt.
CI_DIR := build/ci
ci:
	@mkdir -p $(CI_DIR); rm -f $(CI_DIR)/times.txt $(CI_DIR)/*.rc; rc=0; ci_start=$$(date +%s); \
	( start=$$(date +%s); \
	  $(MAKE) --no-print-directory coverage VLT_JOBS=$(NPROC) > $(CI_DIR)/coverage.log 2>&1; \
	  echo $$? > $(CI_DIR)/coverage.rc; \
	  echo "coverage $$(( $$(date +%s) - start )) s (background)" >> $(CI_DIR)/times.txt ) & coverage_pid=$$!; \
	( start=$$(date +%s); \
	  $(MAKE) --no-print-directory formal > $(CI_DIR)/formal.log 2>&1; echo $$? > $(CI_DIR)/formal.rc; \
	  echo "formal $$(( $$(date +%s) - start )) s (background)" >> $(CI_DIR)/times.txt ) & formal_pid=$$!; \
	for t in lint elab test mutants formal coverage; do \
	  echo "==== make $$t"; start=$$(date +%s); \
	  case $$t in \
	    formal|coverage) \
	      if [ $$t = formal ]; then wait $$formal_pid; else wait $$coverage_pid; fi; \
	      cat $(CI_DIR)/$$t.log; \
	      [ "$$(cat $(CI_DIR)/$$t.rc 2>/dev/null)" = 0 ] || { echo "==== make $$t FAILED"; rc=1; };; \
	    *) $(MAKE) --no-print-directory $$t || { echo "==== make $$t FAILED"; rc=1; };; \
	  esac; \
	  echo "$$t $$(( $$(date +%s) - start )) s" >> $(CI_DIR)/times.txt; \
	done; \
	echo "total $$(( $$(date +%s) - ci_start )) s" >> $(CI_DIR)/times.txt; \
	echo "==== stage times"; cat $(CI_DIR)/times.txt; exit $$rc

# Floating-point and fixed-point receivers on the 20 dB channel
LINK_DIR     := build/link
REF_SOURCES  := $(wildcard dv/model/gbk_ref*.c)
LINK_SYMBOLS ?= 1e7
link:
	@mkdir -p $(LINK_DIR)
	gcc -std=c99 -O2 -Wall -Idv/model -o $(LINK_DIR)/gbk_link \
	  dv/model/gbk_link.c dv/model/gbk_meas.c dv/model/gbk_chan.c dv/model/gbk_float.c \
	  $(REF_SOURCES) -lm
	$(LINK_DIR)/gbk_link -n $(LINK_SYMBOLS) | tee $(LINK_DIR)/link.txt

clean:
	rm -rf build
