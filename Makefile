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
# any failure fails ci
ci:
	@rc=0; for t in lint elab test mutants formal coverage; do \
	  echo "==== make $$t"; $(MAKE) --no-print-directory $$t || { echo "==== make $$t FAILED"; rc=1; }; \
	done; exit $$rc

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
