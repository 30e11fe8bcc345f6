# Grosbeak-RXDSP: build and check.  Commands live in tools/tools.mk,
# tools and steps in tools/README.rst.
#   make lint | elab | test [TESTS=pattern] | mutants | synth | ci | clean

.DEFAULT_GOAL := ci
include tools/tools.mk
# The verification and formal steps (vlt-test, coverage, formal), in their
# owners' files; not part of ci.
include $(wildcard dv/verilator.mk formal/formal.mk)

.PHONY: ci clean
# lint, elab, test, mutants in that order; all run, and any failure fails ci.
ci:
	@rc=0; for t in lint elab test mutants; do \
	  echo "==== make $$t"; $(MAKE) --no-print-directory $$t || { echo "==== make $$t FAILED"; rc=1; }; \
	done; exit $$rc

clean:
	rm -rf build
