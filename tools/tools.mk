# =============================================================================
# tools.mk : every tool command line of the Grosbeak-RXDSP flow
# =============================================================================
# Included by the Makefile at the repo root; run from there.  Tool versions
# and which tool runs which step: tools/README.rst.

SHELL         := bash
export TMPDIR := /tmp

PYTHON    ?= python3
NPROC     := $(shell nproc)
FLOW      := build/flow
TOP       := gbk_top
FILELIST  := rtl/gbk.f
VLT       := rtl/lint.vlt
SDC       := syn/gbk_top.sdc

# -----------------------------------------------------------------------------
# Builds: the shipped ones, and SYMBOLS=16 (the layout width), for lint and elab
# -----------------------------------------------------------------------------
BUILDS    := default no_mlse no_monitor symbols16
G_default    := -GSYMBOLS=128 -GHAS_MLSE=1 -GHAS_MONITOR=1
G_no_mlse    := -GHAS_MLSE=0
G_no_monitor := -GHAS_MONITOR=0
G_symbols16  := -GSYMBOLS=16

# Runs $(2) for each build, all at once (Verilator takes over two minutes on
# a 128-symbol build), logging to $(FLOW)/$(1)/<build>.log; reports every
# build, fails if any failed.
define each_build
	@mkdir -p $(FLOW)/$(1); rm -f $(FLOW)/$(1)/*.rc; \
	$(foreach b,$(BUILDS), \
	  ( $(2) $(G_$(b)) > $(FLOW)/$(1)/$(b).log 2>&1; echo $$? > $(FLOW)/$(1)/$(b).rc ) &) \
	wait; rc=0; \
	$(foreach b,$(BUILDS), \
	  if [ "$$(cat $(FLOW)/$(1)/$(b).rc 2>/dev/null)" = 0 ]; then \
	    echo "$(1) $(b): ok"; \
	  else \
	    echo "$(1) $(b): FAILED ($(FLOW)/$(1)/$(b).log)"; head -n 40 $(FLOW)/$(1)/$(b).log; rc=1; \
	  fi;) \
	exit $$rc
endef

# -----------------------------------------------------------------------------
# lint: Verilator and slang
# -----------------------------------------------------------------------------
VERILATOR_LINT := verilator --lint-only -Wall --Mdir $(FLOW)/lint/obj_dir \
                  --top-module $(TOP) $(VLT) -f $(FILELIST)
# slang waivers are the "// slang: OPTION reason" lines of rtl/lint.vlt.
SLANG_WAIVERS  := $(shell sed -n 's|^// *slang: *\(-[^ ]*\).*|\1|p' $(VLT))
# -Wextra -Werror: slang with its wider warning set, each warning fatal, as
# -Wall is for Verilator.
SLANG_LINT     := slang --top $(TOP) -f $(FILELIST) --error-limit 0 -Wextra -Werror \
                  $(SLANG_WAIVERS)

.PHONY: lint lint-verilator lint-slang
# Both tools run, whatever the first finds.
lint:
	@rc=0; $(MAKE) --no-print-directory lint-verilator || rc=1; \
	$(MAKE) --no-print-directory lint-slang || rc=1; exit $$rc
lint-verilator:
	$(call each_build,lint/verilator,$(VERILATOR_LINT))
lint-slang:
	$(call each_build,lint/slang,$(SLANG_LINT))

# -----------------------------------------------------------------------------
# elab: gatesyn's checks of synthesizable RTL (latches, loops, drivers)
# -----------------------------------------------------------------------------
GATESYN_LINT := gatesyn lint --top $(TOP) --rules chip --no-latches -f $(FILELIST)

.PHONY: elab
elab:
	$(call each_build,elab,$(GATESYN_LINT))

# -----------------------------------------------------------------------------
# test and mutants: Poppy
# -----------------------------------------------------------------------------
# One thread a simulation: the runners start one per core.
# Every test starts the design under test from a random state.
RANDOM_START := gbk_top gbk_dfe
SIM          := env RANDOM_START='$(RANDOM_START)' bash tools/sim.sh
TESTS        ?=
TEST_TIMEOUT ?= 600

.PHONY: test mutants mutants-tb
test:
	$(PYTHON) dv/run_tests.py --sim "$(SIM)" --timeout $(TEST_TIMEOUT) \
	  $(if $(TESTS),--tests '$(TESTS)')
mutants:
	$(PYTHON) dv/mutants/run_mutants.py --sim "$(SIM)" --timeout $(TEST_TIMEOUT)
# The same table with the RTL's assertion blocks left out: what the testbench
# kills on its own. Not part of make ci.
mutants-tb:
	$(PYTHON) dv/mutants/run_mutants.py --sim "$(SIM)" --timeout $(TEST_TIMEOUT) --no-assertions

# -----------------------------------------------------------------------------
# synth: gatesyn, ASAP7 slow corner (SS, 0.63 V, 100 C), RVT cells only
# -----------------------------------------------------------------------------
# RVT alone, deliberately: it is the platform's primary Vt, the one its LEF,
# GDS and fill cells are set up for, and gatesyn takes every Vt it is given,
# so mixing in LVT/SLVT would buy timing with leakage and hide slow paths.
# OpenROAD-flow-scripts' flow folder comes from the environment; synth and
# pnr fail when it is not set, other targets do not need it.
FLOW_HOME    ?=
ASAP7_LIBDIR := $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_LIBS   := $(addprefix $(ASAP7_LIBDIR)/asap7sc7p5t_, \
                  SEQ_RVT_SS_nldm_220123.lib \
                  INVBUF_RVT_SS_nldm_220122.lib.gz \
                  SIMPLE_RVT_SS_nldm_211120.lib.gz \
                  AO_RVT_SS_nldm_211120.lib.gz \
                  OA_RVT_SS_nldm_211120.lib.gz)
# The platform's own list: fractional drives and scan/clock-gate cells.
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
# The three shipped builds at full width, each in build/flow/synth/<build>/.
# make synth SYNTH_BUILDS=default takes one.
SYNTH_BUILDS            ?= default no_mlse no_monitor
SYNTH_PARAMS_default    := SYMBOLS=128,HAS_MLSE=1,HAS_MONITOR=1
SYNTH_PARAMS_no_mlse    := SYMBOLS=128,HAS_MLSE=0,HAS_MONITOR=1
SYNTH_PARAMS_no_monitor := SYMBOLS=128,HAS_MLSE=1,HAS_MONITOR=0
SYNTH_UNITS    := u_align u_corr u_ffe u_dfe u_symout g_mlse.u_mlse u_dec_y_delay g_mlse.u_dec_delay \
                  u_coef u_regs u_cal_og \
                  u_cal_skew u_cdr u_adapt g_mon.u_mon u_seq
# Units that a build leaves out. Every other unit must have a register in
# the netlist, and these must have none.
SYNTH_ABSENT_default    :=
SYNTH_ABSENT_no_mlse    := g_mlse.u_mlse g_mlse.u_dec_delay
SYNTH_ABSENT_no_monitor := g_mon.u_mon
SYNTH_DIR      := $(FLOW)/synth
# ps that the netlist is built with in hand (GBK_SYNTH_MARGIN of the SDC).
# Every report times the SDC as written, where each build must show
# SYNTH_SLACK_GOAL ps of worst slack with an ideal clock, on the worst path
# into every unit, and on every path that the layout estimate lists.
# Endpoints below SYNTH_LISTED ps are listed by unit.
SYNTH_MARGIN     ?= 200
SYNTH_SLACK_GOAL := 100
SYNTH_LISTED     := 500

# Every timing exception of the constraints has a "# Reason:" line just above.
SYNTH_EXCEPTIONS := set_false_path|set_multicycle_path|set_max_delay|set_min_delay|set_disable_timing|set_case_analysis|unset_path_exceptions

# A figure of summary.txt: $(call synth_figure,key,file)
synth_figure = sed -n "s/^$(1) *\(-\{0,1\}[0-9.]*\) ps.*/\1/p" $(2)

# Each build runs on NPROC threads, one after the other; make synth NPROC=4
# keeps the run to four cores.
.PHONY: synth
synth:
	@[ -n "$(FLOW_HOME)" ] || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@for f in $(SYNTH_LIBS); do [ -f $$f ] || { echo "synth: missing Liberty file $$f"; exit 1; }; done
	@awk 'FNR == 1 { last = "" } \
	  /^[[:space:]]*($(SYNTH_EXCEPTIONS))([[:space:]]|$$)/ && last !~ /^[[:space:]]*# Reason:/ \
	    { print "synth: FAILED: timing exception without a reason line above it, " FILENAME ":" FNR; bad = 1 } \
	  NF { last = $$0 } END { exit bad }' syn/*.sdc
	@rc=0; for build in $(SYNTH_BUILDS); do \
	  case $$build in \
	    default) params=$(SYNTH_PARAMS_default); absent="$(SYNTH_ABSENT_default)";; \
	    no_mlse) params=$(SYNTH_PARAMS_no_mlse); absent="$(SYNTH_ABSENT_no_mlse)";; \
	    no_monitor) params=$(SYNTH_PARAMS_no_monitor); absent="$(SYNTH_ABSENT_no_monitor)";; \
	    *) echo "synth: unknown build $$build"; rc=1; continue;; \
	  esac; \
	  dir=$(SYNTH_DIR)/$$build; log=$$dir/gatesyn.log; sum=$$dir/summary.txt; \
	  rm -rf $$dir; mkdir -p $$dir; start=$$(date +%s); \
	  echo "==== synth $$build ($$params), commit $$(git rev-parse --short HEAD 2>/dev/null)$$(git status --porcelain rtl syn 2>/dev/null | grep -q . && echo ' with local changes')"; \
	  set -o pipefail; gatesyn tools/synth.tcl top=$(TOP) filelist=$(FILELIST) sdc=$(SDC) out=$$dir \
	    threads=$(NPROC) params=$$params "libs=$(SYNTH_LIBS)" margin=$(SYNTH_MARGIN) listed=$(SYNTH_LISTED) \
	    "dont_use=$(SYNTH_DONT_USE)" "units=$(SYNTH_UNITS)" > $$log 2>&1 \
	    || { echo "synth $$build: FAILED: synthesis exited non-zero ($$log)"; tail -n 20 $$log; rc=1; continue; }; \
	  echo "---- synth summary $$build ($$dir), $$(( $$(date +%s) - start )) s on $(NPROC) threads ----"; \
	  cat $$sum; \
	  grep -h -E '\[FLOW-04[0-2]\]' $$log || true; \
	  if grep -q 'SDC-00[26]' $$log; then \
	    echo "synth $$build: FAILED: constraints that did not apply or ports left untimed (SDC-002/006)"; rc=1; fi; \
	  if grep -q '\[FLOW-042\]' $$log; then \
	    echo "synth $$build: FAILED: FLOW-042, a path misses the clock by far and synthesis relaxed the whole clock"; rc=1; fi; \
	  for figure in worst_slack estimate; do \
	    value=$$($(call synth_figure,$$figure,$$sum)); \
	    if [ -z "$$value" ]; then \
	      echo "synth $$build: FAILED: no $$figure in $$sum"; rc=1; \
	    elif awk -v v=$$value -v g=$(SYNTH_SLACK_GOAL) 'BEGIN { exit !(v < g) }'; then \
	      echo "synth $$build: FAILED: $$figure $$value ps, below the $(SYNTH_SLACK_GOAL) ps goal"; rc=1; \
	    else \
	      echo "synth $$build: $$figure $$value ps, at least $(SYNTH_SLACK_GOAL) ps"; fi; \
	  done; \
	  if ! grep -q '^outputs ' $$sum; then \
	    echo "synth $$build: FAILED: no output port check in $$sum"; rc=1; \
	  elif ! grep -q '^outputs *all [0-9]* output bits from a flip-flop' $$sum; then \
	    echo "synth $$build: FAILED: output ports not driven by a flip-flop:"; grep '^not_from_flop' $$sum; rc=1; fi; \
	  for unit in $(SYNTH_UNITS); do \
	    for way in in out; do \
	      grep -q -E "^path $$unit +$$way +(-?[0-9.]+ +[0-9]+ |none below |not in this build)" $$sum || \
	        { echo "synth $$build: FAILED: no worst path $$way for $$unit in $$sum"; rc=1; }; \
	    done; \
	    row=$$(grep -E "^path $$unit +in " $$sum | head -n 1); \
	    case " $$absent " in *" $$unit "*) left_out=1;; *) left_out=0;; esac; \
	    if echo "$$row" | grep -q 'not in this build'; then \
	      [ $$left_out = 1 ] || { echo "synth $$build: FAILED: $$unit has no register in the netlist"; rc=1; }; \
	    elif [ $$left_out = 1 ]; then \
	      echo "synth $$build: FAILED: $$unit is in the netlist of a build that leaves it out"; rc=1; \
	    elif echo "$$row" | grep -q 'none below'; then \
	      echo "synth $$build: unit $$unit: no path in below $(SYNTH_LISTED) ps"; \
	    else \
	      slack=$$(echo "$$row" | awk '{ print $$4 }'); \
	      if ! [[ "$$slack" =~ ^-?[0-9]+(\.[0-9]+)?$$ ]]; then \
	        echo "synth $$build: FAILED: unit $$unit: no slack in '$$row'"; rc=1; \
	      elif awk -v v=$$slack -v g=$(SYNTH_SLACK_GOAL) 'BEGIN { exit !(v < g) }'; then \
	        echo "synth $$build: FAILED: unit $$unit: worst path in $$slack ps, below the $(SYNTH_SLACK_GOAL) ps goal:"; \
	        echo "  $$row"; rc=1; \
	      else \
	        echo "synth $$build: unit $$unit: worst path in $$slack ps"; fi; \
	    fi; \
	  done; \
	  for key in reset_path reset_recovery; do \
	    row=$$(grep -E "^$$key " $$sum); slack=$$(echo "$$row" | awk '{ print $$2 }'); \
	    if [ -z "$$row" ]; then \
	      echo "synth $$build: FAILED: no $$key line in $$sum"; rc=1; \
	    elif [ "$$slack" = none ] && [ $$key = reset_recovery ]; then \
	      echo "synth $$build: $$key: i_rst_n reaches no asynchronous set or clear"; \
	    elif ! [[ "$$slack" =~ ^-?[0-9]+(\.[0-9]+)?$$ ]]; then \
	      echo "synth $$build: FAILED: no slack in '$$row'"; rc=1; \
	    elif awk -v v=$$slack -v g=$(SYNTH_SLACK_GOAL) 'BEGIN { exit !(v < g) }'; then \
	      echo "synth $$build: FAILED: $$key $$slack ps, below the $(SYNTH_SLACK_GOAL) ps goal:"; echo "  $$row"; rc=1; \
	    else \
	      echo "synth $$build: $$key $$slack ps, at least $(SYNTH_SLACK_GOAL) ps"; fi; \
	  done; \
	  for key in estimate_lines endpoints; do \
	    line=$$(grep -E "^$$key " $$sum); \
	    if ! echo "$$line" | grep -q -E '[0-9]+ read, 0 unparsed|, 0 lines unparsed'; then \
	      echo "synth $$build: FAILED: lines of a report not parsed, or no count: $${line:-no $$key line}"; rc=1; fi; \
	  done; \
	  paths=$$(grep -c '^estimate_path .* -> ' $$sum); \
	  below=$$(awk -v g=$(SYNTH_SLACK_GOAL) '$$1 == "estimate_path" && $$3 ~ /^-?[0-9.]+$$/ && $$3 < g' $$sum); \
	  odd=$$(awk '$$1 == "estimate_path" && $$2 != "module" && ($$3 !~ /^-?[0-9.]+$$/ || $$4 !~ /^-?[0-9.]+$$/)' $$sum); \
	  if [ "$$paths" = 0 ]; then \
	    echo "synth $$build: FAILED: no path of the layout estimate in $$sum"; rc=1; \
	  elif [ -n "$$odd" ]; then \
	    echo "synth $$build: FAILED: estimate paths without a slack:"; echo "$$odd"; rc=1; \
	  elif [ -n "$$below" ]; then \
	    echo "synth $$build: FAILED: $$(echo "$$below" | wc -l) of $$paths paths of the layout estimate below the $(SYNTH_SLACK_GOAL) ps goal:"; \
	    echo "$$below"; rc=1; \
	  else \
	    echo "synth $$build: every one of $$paths paths of the layout estimate at least $(SYNTH_SLACK_GOAL) ps"; fi; \
	done; exit $$rc

# -----------------------------------------------------------------------------
# check-tools: every tool the flow calls is on PATH, runs, and is no older
# than the version the flow was checked with
# -----------------------------------------------------------------------------
# tool:version, the version as the tool prints it, a date with dots for
# Poppy. Verible and eqy print no release number (Version head, a commit),
# so for them only presence is checked, and the line says so.
FLOW_TOOLS := verilator:5.052 slang:11.0.0 verible-verilog-format:- poppy:2026.12.14 \
              gatesyn:0.19.0 laypnr:0.25.0 eqcheck:0.14.0 yosys:0.69 sby:0.68 eqy:- \
              yices-smt2:2.7.0 boolector:3.2.4
.PHONY: check-tools
check-tools:
	@bad=0; \
	for entry in $(FLOW_TOOLS); do \
	  tool=$${entry%%:*}; need=$${entry#*:}; \
	  if ! path=$$(command -v $$tool 2>/dev/null); then \
	    echo "check-tools: '$$tool' is not on PATH"; bad=1; continue; \
	  fi; \
	  if ! line=$$($$tool --version 2>&1 | head -n 1) || [ -z "$$line" ]; then \
	    echo "check-tools: '$$tool --version' failed ($$path): $$line"; bad=1; continue; \
	  fi; \
	  if [ "$$need" = - ]; then \
	    echo "check-tools: $$tool ($$path): $$line; prints no release number, version not compared"; continue; \
	  fi; \
	  have=$$(printf '%s\n' "$$line" | grep -oE '[0-9]+([.-][0-9]+)+' | head -n 1 | tr - .); \
	  if [ -z "$$have" ]; then \
	    echo "check-tools: $$tool ($$path): no version number in '$$line', need $$need"; bad=1; \
	  elif [ "$$(printf '%s\n%s\n' "$$need" "$$have" | sort -V | head -n 1)" != "$$need" ]; then \
	    echo "check-tools: $$tool ($$path) is $$have, older than $$need that the flow needs"; bad=1; \
	  else \
	    echo "check-tools: $$tool ($$path): $$have, at least $$need"; \
	  fi; \
	done; \
	exit $$bad

# -----------------------------------------------------------------------------
# synth-at, pnr-at: a step on a clean checkout of one commit
# -----------------------------------------------------------------------------
# make pnr-at COMMIT=<rev> NPROC=2 PNR_JOBS=2 checks the commit out in
# build/at/<rev>/ and runs the step there, so that edits to this tree cannot
# reach a run of an hour. Variables given on the command line pass down.
COMMIT ?=
AT_DIR  = build/at/$(COMMIT)
.PHONY: synth-at pnr-at
synth-at pnr-at:
	@[ -n "$(COMMIT)" ] || { echo "$@: give COMMIT=<rev>"; exit 1; }
	@rev=$$(git rev-parse --verify -q '$(COMMIT)^{commit}') || { echo "$@: no commit $(COMMIT)"; exit 1; }; \
	rm -rf $(AT_DIR) && git clone -q --shared --no-checkout . $(AT_DIR) && \
	git -C $(AT_DIR) checkout -q --detach $$rev && \
	echo "$@: $$(git -C $(AT_DIR) log -1 --format='%h %s') in $(AT_DIR)"
	$(MAKE) --no-print-directory -C $(AT_DIR) $(patsubst %-at,%,$@) PNR_RUN='make $@'

# -----------------------------------------------------------------------------
# pnr: synthesis, layout, equivalence and gate-level checks at 16 symbols
# -----------------------------------------------------------------------------
include tools/pnr.mk
