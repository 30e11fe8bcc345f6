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

# lint, elab, test, mutants, formal and coverage in that order; all run, and
# any failure fails ci. The Verilator builds of coverage start at once in the
# background, because the stages before it leave cores idle, and coverage
# waits for them. Each stage's time goes to build/ci/times.txt.
CI_DIR := build/ci
ci:
	@mkdir -p $(CI_DIR); rm -f $(CI_DIR)/times.txt; rc=0; ci_start=$$(date +%s); \
	$(MAKE) --no-print-directory -f dv/verilator.mk -j$(VLT_JOBS) vlt-build TESTS= \
	  > $(CI_DIR)/vlt-build.log 2>&1 & build_pid=$$!; \
	for t in lint elab test mutants formal coverage; do \
	  if [ $$t = coverage ]; then \
	    wait $$build_pid; echo "Verilator builds done at $$(( $$(date +%s) - ci_start )) s" >> $(CI_DIR)/times.txt; \
	  fi; \
	  echo "==== make $$t"; start=$$(date +%s); \
	  $(MAKE) --no-print-directory $$t || { echo "==== make $$t FAILED"; rc=1; }; \
	  echo "$$t $$(( $$(date +%s) - start )) s" >> $(CI_DIR)/times.txt; \
	done; \
	echo "total $$(( $$(date +%s) - ci_start )) s" >> $(CI_DIR)/times.txt; \
	echo "==== stage times (s)"; cat $(CI_DIR)/times.txt; exit $$rc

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
