# =============================================================================
# pnr.mk : layout of the 16-symbol build and its sign-off checks
# =============================================================================
# Included by tools/tools.mk, after SYNTH_LIBS, SYNTH_DONT_USE, TOP and SDC.

# -----------------------------------------------------------------------------
# Whole block or unit by unit
# -----------------------------------------------------------------------------
# At 16 symbols the block synthesizes to far more than the 40,000 cells up to
# which a block is laid out whole (the count of the last run is in the README,
# section 4.4), and laid out whole it keeps the router far longer than the
# step can wait. It is laid out unit by unit instead (PNR_LAYOUT=units): each
# unit of PNR_UNITS is its own top, with pnr/config.mk and syn/gbk_top.sdc as
# they are, and goes through the steps below in build/pnr/units/<unit>/. The
# whole block is still synthesized, and its netlist runs the gate-level
# benches. PNR_LAYOUT=whole lays out gbk_top in one piece.
PNR_LAYOUT ?= units
PNR_UNIT   ?=

# Main path, the units beside it, the two delay lines and the soft-reset
# copies. The MLSE is taken as its trees, its block and its front (reference
# copies and word control), so that gbk_mlse holds wiring alone. PNR_JOBS
# units run at once, each on NPROC threads, beside the whole-block
# synthesis, and they start longest first so that two lanes end close
# together.
PNR_UNITS := mlse_tree mlse_tree_end mlse_block mlse_front adapt cal_skew cdr ffe cal_og \
             regs seq mon corr align coef dfe dec_y_delay symout soft_reset dec_delay
PNR_JOBS  ?= 1

# Module and parameters of each unit; PARAMS_ names the build parameters it takes.
PNR_MODULE_mlse_tree_end := gbk_mlse_tree
PNR_MODULE_mlse_tree     := gbk_mlse_tree
PNR_MODULE_dec_y_delay   := gbk_delay
PNR_MODULE_dec_delay     := gbk_delay
PNR_FIXED_mlse_tree      := END_GIVEN=0
PNR_FIXED_mlse_tree_end  := END_GIVEN=1

# Delay lines at 16 symbols, as gbk_top sizes them from gbk_pkg. The FFE
# samples and the DFE set (16 x 8 + 165 bits) wait STAGE_SYMOUT - STAGE_DFE
# cycles, and the DFE decisions (16 x 2 bits) wait MLSE_EXTRA. The values
# are written out rather than computed, so that an RTL change that moves
# them leaves the unit matching no instance, which fails pnr-budgets.
PNR_FIXED_dec_y_delay    := WIDTH=293 DEPTH=4
PNR_FIXED_dec_delay      := WIDTH=32 DEPTH=7

PNR_PARAMS_align      := SYMBOLS
PNR_PARAMS_corr       := SYMBOLS
PNR_PARAMS_ffe        := SYMBOLS HAS_MLSE
PNR_PARAMS_dfe        := SYMBOLS
PNR_PARAMS_symout     := SYMBOLS HAS_MLSE
PNR_PARAMS_cal_og     := SYMBOLS
PNR_PARAMS_cal_skew   := SYMBOLS
PNR_PARAMS_cdr        := SYMBOLS
PNR_PARAMS_adapt      := SYMBOLS HAS_MLSE
PNR_PARAMS_mon        := SYMBOLS
PNR_PARAMS_regs       := SYMBOLS HAS_MLSE HAS_MONITOR
PNR_PARAMS_coef       := SYMBOLS HAS_MLSE
PNR_PARAMS_seq        := HAS_MLSE
PNR_PARAMS_mlse_front := SYMBOLS
# No unit: gbk_top itself
PNR_PARAMS_           := SYMBOLS HAS_MLSE HAS_MONITOR

# Build parameters, for synthesis, the reference and the netlist shell
PNR_SYMBOLS     := 16
PNR_HAS_MLSE    := 1
PNR_HAS_MONITOR := 1
PNR_GENERICS    := $(foreach p,$(PNR_PARAMS_$(PNR_UNIT)),-G $(p)=$(PNR_$(p))) \
                   $(addprefix -G ,$(PNR_FIXED_$(PNR_UNIT)))

PNR_TOP      := $(if $(PNR_UNIT),$(or $(PNR_MODULE_$(PNR_UNIT)),gbk_$(PNR_UNIT)),$(TOP))
PNR          := build/pnr$(if $(PNR_UNIT),/units/$(PNR_UNIT))
PNR_ABS      := $(abspath $(PNR))
PNR_CONFIG   := $(abspath pnr/config.mk)
PNR_NAME     := $(if $(PNR_UNIT),gbk_$(PNR_UNIT)_s$(PNR_SYMBOLS),$(shell sed -n 's/^export DESIGN_NICKNAME *= *//p' pnr/config.mk))
PNR_WORK     := $(PNR_ABS)/orfs
PNR_RESULTS  := $(PNR_WORK)/results/asap7/$(PNR_NAME)/base
PNR_REPORTS  := $(PNR_WORK)/reports/asap7/$(PNR_NAME)/base
PNR_LOGS     := $(PNR_WORK)/logs/asap7/$(PNR_NAME)/base
PNR_NETLIST  := $(PNR)/synth/$(PNR_TOP).v
PNR_STAGES   := $(PNR)/synth/stages
PNR_TIMEOUT  ?= 3600
# The target that the layout table names; pnr-at sets it
PNR_RUN      ?= make pnr

# pnr copies rtl/ at its start and passes the copy on, so that every netlist
# and reference of one run comes from the same sources while the tree is
# being edited. A step run by hand reads rtl/.
PNR_SOURCES  := build/pnr/rtl
PNR_FILELIST ?= $(FILELIST)

# The units that a run lays out, written at its start. pnr-check reads no
# result older than this file.
PNR_RUN_UNITS := build/pnr/units.txt

# Port budgets of each unit, derived from the elaborated block by
# pnr/port_budget.py and read by the SDC through GBK_PORT_BUDGET
PNR_BUDGETS     := build/pnr/budgets
PNR_BUDGET_FILE := $(if $(PNR_UNIT),$(abspath $(PNR_BUDGETS))/$(PNR_UNIT).tcl)
PNR_BUDGET_ENV  := $(if $(PNR_BUDGET_FILE),env GBK_PORT_BUDGET=$(PNR_BUDGET_FILE))

# The cell models of dv/gl/gl_cells.f are found through $FLOW_HOME
export FLOW_HOME

# Build parameters of the netlist shell
PNR_GL_DEFINES  := -D GBK_GL_SYMBOLS=$(PNR_SYMBOLS) -D GBK_GL_HAS_MLSE=$(PNR_HAS_MLSE) \
                   -D GBK_GL_HAS_MONITOR=$(PNR_HAS_MONITOR)

# -----------------------------------------------------------------------------
# Synthesis: gatesyn, as `make synth`, with the stages that guide eqcheck
# -----------------------------------------------------------------------------
PNR_GATESYN := $(PNR_BUDGET_ENV) \
               gatesyn --top $(PNR_TOP) $(PNR_GENERICS) $(addprefix --lib ,$(SYNTH_LIBS)) \
               $(foreach p,$(SYNTH_DONT_USE),--dont-use '$(p)') --sdc $(SDC) \
               $(if $(PNR_BUDGET_FILE),--sdc-dir $(abspath $(PNR_BUDGETS))) \
               --same-polarity --reset i_rst_n --threads $(NPROC) \
               --stages $(PNR_STAGES) --removed $(PNR)/synth/removed.txt \
               --stat $(PNR)/synth/cells.txt -o $(PNR_NETLIST) -f $(PNR_FILELIST)

# -----------------------------------------------------------------------------
# Layout: laypnr under OpenROAD-flow-scripts
# -----------------------------------------------------------------------------
# 1_2_yosys.v and .sdc are put in place by hand and given to make as old
# (-o), so the flow starts from gatesyn's netlist and never runs Yosys.
LAYPNR_EXE := $(shell command -v laypnr)
PNR_ORFS := $(PNR_BUDGET_ENV) make -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(PNR_CONFIG) \
            DESIGN_NAME=$(PNR_TOP) DESIGN_NICKNAME=$(PNR_NAME) \
            WORK_HOME=$(PNR_WORK) FLOW_HOME=$(FLOW_HOME) \
            OPENROAD_EXE=$(LAYPNR_EXE) NUM_CORES=$(NPROC) \
            SYNTH_NETLIST_FILES=$(abspath $(PNR_NETLIST)) \
            -o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc

# -----------------------------------------------------------------------------
# Wiring: laypnr's check of the routed metal for opens
# -----------------------------------------------------------------------------
# The count of nets without wire in 6_corners.rpt misses a net that is
# routed in part, so check_wiring traces every net by its metal.
define PNR_WIRING_SCRIPT
read_db $::env(PNR_ODB)
puts "wiring_faults [check_wiring]"
endef
export PNR_WIRING_TCL = $(value PNR_WIRING_SCRIPT)
PNR_WIRING := env PNR_ODB=$(PNR_RESULTS)/6_final.odb \
              laypnr -no_init -no_splash -threads $(NPROC) -exit $(abspath $(PNR))/wiring.tcl

# -----------------------------------------------------------------------------
# Port budgets: gatesyn's elaborated references of the block and its units
# -----------------------------------------------------------------------------
# The block is elaborated with every unit's module as a black box, so that the
# wiring of gbk_top and gbk_mlse between the units stays visible, and each
# unit on its own with its layout parameters. pnr/port_budget.py reads both,
# and fails on a unit that it cannot match and on a box that is not exactly
# one unit's.
PNR_UNIT_MODULE = $(or $(PNR_MODULE_$(1)),gbk_$(1))
PNR_BOXES       := $(sort $(foreach u,$(PNR_UNITS),$(call PNR_UNIT_MODULE,$(u))))
PNR_TOP_GENERICS := $(foreach p,$(PNR_PARAMS_),-G $(p)=$(PNR_$(p)))
PNR_BUDGET_TOP  := gatesyn ref --top $(TOP) $(PNR_TOP_GENERICS) --blackbox "$(PNR_BOXES)" \
                   --json $(PNR_BUDGETS)/top.json -o $(PNR_BUDGETS)/top.v -f $(PNR_FILELIST)
PNR_BUDGET_REF  := gatesyn ref --top $(PNR_TOP) $(PNR_GENERICS) \
                   --json $(PNR_BUDGETS)/$(PNR_UNIT).json -o $(PNR_BUDGETS)/$(PNR_UNIT).v -f $(PNR_FILELIST)
comma := ,
space := $(subst ,, )
PNR_BUDGET_UNITS := $(foreach u,$(PNR_UNITS),$(u)=$(call PNR_UNIT_MODULE,$(u)):$(PNR_BUDGETS)/$(u).json$(if \
                    $(PNR_FIXED_$(u)),:$(subst $(space),$(comma),$(strip $(PNR_FIXED_$(u))))))

# -----------------------------------------------------------------------------
# Crossings: the block assembled from its routed units, timed in laypnr
# -----------------------------------------------------------------------------
# gatesyn builds gbk_top with every unit as a box, which should leave the
# wiring between them alone, and names each box by its parameters; its
# reference lists the names. pnr/cross_units.py gives each routed unit
# netlist the name of its box, whose parameters must be exactly those that
# the unit is built with, and pnr/cross_timing.tcl links the block with
# every unit's parasitics and times it at both corners. pnr-check fails on
# any cell of this synthesis that is no unit box, because that logic would
# never be laid out. Tie cells are counted apart: they hold a constant input
# of a unit (the end vector that the MLSE's own trees do not use) and carry
# no logic.
PNR_CROSS         := build/pnr/cross
PNR_CROSS_ABS     := $(abspath $(PNR_CROSS))
PNR_CROSS_GATESYN := gatesyn --top $(TOP) $(PNR_TOP_GENERICS) $(addprefix --lib ,$(SYNTH_LIBS)) \
                     $(foreach p,$(SYNTH_DONT_USE),--dont-use '$(p)') --sdc $(SDC) \
                     $(addprefix --blackbox ,$(PNR_BOXES)) --boxes-by-parameters \
                     --same-polarity --reset i_rst_n --threads $(NPROC) \
                     --stat $(PNR_CROSS)/synth/cells.txt -o $(PNR_CROSS)/synth/top.v -f $(PNR_FILELIST)
PNR_CROSS_REF     := gatesyn ref --top $(TOP) $(PNR_TOP_GENERICS) --blackbox "$(PNR_BOXES)" \
                     --boxes-by-parameters -o $(PNR_CROSS)/synth/ref.v -f $(PNR_FILELIST)
PNR_UNIT_FINAL     = build/pnr/units/$(1)/orfs/results/asap7/gbk_$(1)_s$(PNR_SYMBOLS)/base/6_final
# Every parameter that a unit is built with, as NAME=VALUE,...
PNR_UNIT_PARAMS    = $(subst $(space),$(comma),$(strip $(foreach p,$(PNR_PARAMS_$(1)),$(p)=$(PNR_$(p))) \
                     $(PNR_FIXED_$(1))))
PNR_CROSS_UNITS   := $(foreach u,$(PNR_UNITS),$(u)=$(call PNR_UNIT_MODULE,$(u)):$(call \
                     PNR_UNIT_FINAL,$(u)).v:$(call PNR_UNIT_FINAL,$(u)).spef$(if \
                     $(call PNR_UNIT_PARAMS,$(u)),:$(call PNR_UNIT_PARAMS,$(u))))
PNR_CROSS_STA     := env CROSS_DIR=$(PNR_CROSS_ABS)/sta PYTHON=$(PYTHON) WC_LIB_FILES="$(SYNTH_LIBS)" \
                     BC_LIB_FILES="$(subst _SS_,_FF_,$(SYNTH_LIBS))" \
                     laypnr -no_init -no_splash -threads $(NPROC) -exit $(abspath pnr/cross_timing.tcl)

# -----------------------------------------------------------------------------
# Equivalence: eqcheck of the routed netlist against the RTL
# -----------------------------------------------------------------------------
# eqcheck refuses inputs in its own folder, so they go one folder below.
PNR_EQ     := $(PNR)/eq
PNR_EQ_REF := gatesyn ref --top $(PNR_TOP) $(PNR_GENERICS) $(addprefix --lib ,$(SYNTH_LIBS)) \
              --findings $(PNR_EQ)/in/findings.txt -o $(PNR_EQ)/in/ref.v -f $(PNR_FILELIST)
PNR_EQ_LIBS := $(shell printf "'%s', " $(SYNTH_LIBS) | sed 's/, $$//')

define PNR_EQ_JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/routed.v', 'in/ref.v.boxes']
verilog_design1_top: '$(PNR_TOP)'
verilog_design2_top: '$(PNR_TOP)'
liberty_files: [$(PNR_EQ_LIBS)]
mode: replace
golden_x: free
coarse_cells: true
clock: ['i_clk']
hints: ['in/stages']
budget_wall_s: 1800
report_json: 'report.json'
log_file: 'eqcheck.log'
endef
export PNR_EQ_JOB

# -----------------------------------------------------------------------------
# Gate-level simulation: Poppy on the synthesized netlist
# -----------------------------------------------------------------------------
# The netlist's top is renamed so that dv/gl/gbk_gl_shell.sv can stand in
# for gbk_top with the parameters that the testbench sets.
PNR_GL       := $(PNR)/gl
PNR_GL_SIM   := poppy sim --threads $(NPROC) -nospecify $(PNR_GL_DEFINES) --seed 1
PNR_GL_SMOKE := $(PNR_GL_SIM) -f dv/gl/gl_top.f -f $(PNR_GL)/tb.f $(PNR_GL)/$(TOP)_netlist.v --top gbk_tb_top \
                -G SYMBOLS=$(PNR_SYMBOLS) -G HAS_MLSE=$(PNR_HAS_MLSE) \
                -G HAS_MONITOR=$(PNR_HAS_MONITOR) +TEST=smoke +NAME=gbk_gl_smoke +WORDS=500
PNR_GL_RESET := $(PNR_GL_SIM) -f dv/gl/gl_reset.f $(PNR_GL)/$(TOP)_netlist.v --top gbk_gl_reset_tb

# -----------------------------------------------------------------------------
# Targets
# -----------------------------------------------------------------------------
# Each step runs if its inputs exist and logs its exit code and time to
# $(PNR)/steps.txt, in place of the line of an earlier run; pnr-check then
# reads the results, and any step that did not run leaves a result missing,
# which fails.
.PHONY: pnr pnr-all pnr-whole pnr-units pnr-unit pnr-budgets pnr-budgets-steps pnr-budget-ref \
        pnr-synth pnr-layout pnr-wiring pnr-eqcheck pnr-gl pnr-cross-synth pnr-cross pnr-check

PNR_MAKE := $(MAKE) --no-print-directory PNR_FILELIST=$(PNR_SOURCES)/gbk.f

# Runs a step: $(1) name, $(2) log, $(3) command.
define pnr_step
	@start=$$(date +%s); set -o pipefail; \
	( $(3) ) > $(2) 2>&1; rc=$$?; \
	touch $(PNR)/steps.txt; sed -i '/^$(1) /d' $(PNR)/steps.txt; \
	echo "$(1) $$rc $$(( $$(date +%s) - start ))" >> $(PNR)/steps.txt; \
	echo "pnr: $(1) exit $$rc, $$(( $$(date +%s) - start )) s ($(2))"; exit $$rc
endef

pnr:
	@[ -n "$(FLOW_HOME)" ] || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@[ -n "$(LAYPNR_EXE)" ] || { echo "pnr: laypnr is not on PATH"; exit 1; }
	@[ -z "$(PNR_UNIT)" ] || { echo "pnr: for one unit, make pnr-unit PNR_UNIT=$(PNR_UNIT)"; exit 1; }
	@rm -rf $(PNR) && mkdir -p $(PNR)/synth && : > $(PNR)/steps.txt
	@printf '%s\n' $(if $(filter whole,$(PNR_LAYOUT)),$(TOP),$(PNR_UNITS)) > $(PNR_RUN_UNITS)
	@mkdir -p $(PNR_SOURCES) && cp rtl/*.sv $(PNR_SOURCES)/ && \
	sed 's|^rtl/|$(PNR_SOURCES)/|' $(FILELIST) > $(PNR_SOURCES)/gbk.f && \
	{ date -u '+%F %T UTC'; git log -1 --format='%H'; git status --short rtl; } > $(PNR_SOURCES)/state.txt
	@echo "pnr: $(TOP) at $(PNR_SYMBOLS) symbols, laid out $(if $(filter whole,$(PNR_LAYOUT)),whole,unit by unit: $(PNR_UNITS))"
	@start=$$(date +%s); \
	if [ "$(PNR_LAYOUT)" = whole ]; then \
	  $(PNR_MAKE) pnr-synth && $(PNR_MAKE) pnr-layout && $(PNR_MAKE) pnr-wiring && $(PNR_MAKE) pnr-eqcheck; \
	  $(PNR_MAKE) pnr-gl; \
	else \
	  $(PNR_MAKE) pnr-budgets && $(PNR_MAKE) -j$(PNR_JOBS) pnr-all && $(PNR_MAKE) pnr-cross; \
	fi; \
	echo "run $$? $$(( $$(date +%s) - start ))" >> $(PNR)/steps.txt; \
	$(PNR_MAKE) pnr-check

# The whole-block synthesis and its gate-level benches run as one more job
# beside the units, after the first, which takes longest, and the synthesis
# of the block around the units as another.
pnr-all: $(firstword $(addprefix pnr-unit-,$(PNR_UNITS))) pnr-whole pnr-cross-synth \
         $(wordlist 2,$(words $(PNR_UNITS)),$(addprefix pnr-unit-,$(PNR_UNITS)))
pnr-whole:
	-@$(MAKE) --no-print-directory pnr-synth && $(MAKE) --no-print-directory pnr-gl

# Every unit; one that fails leaves the others to run.
pnr-units: $(addprefix pnr-unit-,$(PNR_UNITS))
pnr-unit-%:
	-@$(MAKE) --no-print-directory pnr-unit PNR_UNIT=$*

# One unit, from synthesis to its own check: make pnr-unit PNR_UNIT=<unit>.
# Its port budget comes from an earlier pnr-budgets, or is derived first.
pnr-unit:
	@[ -n "$(filter $(PNR_UNIT),$(PNR_UNITS))" ] || { echo "pnr-unit: PNR_UNIT is one of $(PNR_UNITS)"; exit 1; }
	@[ -f $(PNR_BUDGET_FILE) ] || $(MAKE) --no-print-directory pnr-budgets PNR_UNIT=
	@rm -rf $(PNR) && mkdir -p $(PNR)/synth && : > $(PNR)/steps.txt
	@echo "pnr: unit $(PNR_UNIT), $(PNR_TOP) $(PNR_GENERICS)"
	@[ -f $(PNR_BUDGET_FILE) ] && $(MAKE) --no-print-directory pnr-synth && \
	$(MAKE) --no-print-directory pnr-layout && $(MAKE) --no-print-directory pnr-wiring && \
	$(MAKE) --no-print-directory pnr-eqcheck; \
	$(MAKE) --no-print-directory pnr-check

# Port budgets of every unit in $(PNR_BUDGETS). The exit code goes to
# build/pnr/steps.txt, as a step's does.
pnr-budgets:
	@start=$$(date +%s); $(MAKE) --no-print-directory pnr-budgets-steps; rc=$$?; \
	touch build/pnr/steps.txt; sed -i '/^budgets /d' build/pnr/steps.txt; \
	echo "budgets $$rc $$(( $$(date +%s) - start ))" >> build/pnr/steps.txt; exit $$rc
pnr-budgets-steps:
	@rm -rf $(PNR_BUDGETS) && mkdir -p $(PNR_BUDGETS)
	@for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-budget-ref PNR_UNIT=$$unit || exit 1; \
	done
	@$(PNR_BUDGET_TOP) > $(PNR_BUDGETS)/top.log 2>&1 || { echo "pnr: budgets FAILED ($(PNR_BUDGETS)/top.log)"; exit 1; }
	@$(PYTHON) pnr/port_budget.py --top $(PNR_BUDGETS)/top.json --boxes $(PNR_BUDGETS)/top.v.boxes \
	  --top-name $(TOP) --out $(PNR_BUDGETS) $(PNR_BUDGET_UNITS) > $(PNR_BUDGETS)/budgets.log 2>&1; \
	rc=$$?; grep -E '^(unit|  total)|port_budget' $(PNR_BUDGETS)/budgets.log; \
	echo "pnr: budgets exit $$rc ($(PNR_BUDGETS)/report.txt)"; exit $$rc
pnr-budget-ref:
	@$(PNR_BUDGET_REF) > $(PNR_BUDGETS)/$(PNR_UNIT).log 2>&1 || \
	  { echo "pnr: reference of $(PNR_UNIT) FAILED ($(PNR_BUDGETS)/$(PNR_UNIT).log)"; exit 1; }

# A clock that the synthesis estimate misses is left to the layout, whose own
# slack decides, so that a unit's layout figures are there to read.
pnr-synth:
	@mkdir -p $(PNR)/synth
	$(call pnr_step,synth,$(PNR)/synth/gatesyn.log,$(PNR_GATESYN))
	@grep -h -E '\[FLOW-04[02]\]' $(PNR)/synth/gatesyn.log || true
	@if grep -q -E 'SDC-00[26]|\[FLOW-042\]' $(PNR)/synth/gatesyn.log; then \
	  echo "pnr: synthesis FAILED: constraints not applied, or the clock relaxed"; exit 1; fi
	@if grep '\[FLOW-040\]' $(PNR)/synth/gatesyn.log | grep -q 'is missed'; then \
	  echo "pnr: the synthesis estimate misses the clock; the layout's slack decides"; fi

pnr-layout:
	@rm -rf $(PNR_WORK) && mkdir -p $(PNR_RESULTS)
	@cp $(PNR_NETLIST) $(PNR_RESULTS)/1_2_yosys.v && cp $(SDC) $(PNR_RESULTS)/1_2_yosys.sdc
	$(call pnr_step,layout,$(PNR)/layout.log,cd $(PNR) && MAKEFLAGS= timeout $(PNR_TIMEOUT) $(PNR_ORFS))

pnr-wiring:
	@printf '%s\n' "$$PNR_WIRING_TCL" > $(PNR)/wiring.tcl
	$(call pnr_step,wiring,$(PNR)/wiring.log,$(PNR_WIRING))

pnr-eqcheck:
	@rm -rf $(PNR_EQ) && mkdir -p $(PNR_EQ)/in
	@cp $(PNR_RESULTS)/6_final.v $(PNR_EQ)/in/routed.v && cp -r $(PNR_STAGES) $(PNR_EQ)/in/stages
	@echo "$$PNR_EQ_JOB" > $(PNR_EQ)/job.yaml
	$(call pnr_step,reference,$(PNR_EQ)/ref.log,$(PNR_EQ_REF))
	$(call pnr_step,eqcheck,$(PNR_EQ)/run.log,cd $(PNR_EQ) && eqcheck --config job.yaml)

pnr-gl:
	@mkdir -p $(PNR_GL)
	@sed 's/^module $(TOP)(/module $(TOP)_netlist(/' $(PNR_NETLIST) > $(PNR_GL)/$(TOP)_netlist.v
	@sed '/^-f rtl\//d' dv/tb/tb_top.f > $(PNR_GL)/tb.f
	-$(call pnr_step,gl_smoke,$(PNR_GL)/smoke.log,$(PNR_GL_SMOKE))
	$(call pnr_step,gl_reset,$(PNR_GL)/reset.log,$(PNR_GL_RESET))

# The crossing steps log to $(PNR_CROSS)/steps.txt, apart from the jobs that
# run beside them.
pnr-cross-synth:
	-@rm -rf $(PNR_CROSS) && mkdir -p $(PNR_CROSS)/synth && : > $(PNR_CROSS)/steps.txt && \
	$(MAKE) --no-print-directory PNR=$(PNR_CROSS) pnr-cross-synth-steps
pnr-cross-synth-steps:
	$(call pnr_step,cross_reference,$(PNR_CROSS)/synth/ref.log,$(PNR_CROSS_REF))
	$(call pnr_step,cross_synth,$(PNR_CROSS)/synth/gatesyn.log,$(PNR_CROSS_GATESYN) && \
	  ! grep -q -E 'SDC-00[26]|\[FLOW-042\]' $(PNR_CROSS)/synth/gatesyn.log)

pnr-cross:
	@[ -f $(PNR_CROSS)/steps.txt ] || $(MAKE) --no-print-directory pnr-cross-synth
	@rm -rf $(PNR_CROSS)/sta && mkdir -p $(PNR_CROSS)/sta && cp $(PNR_CROSS)/synth/top.v $(PNR_CROSS)/sta/
	@$(MAKE) --no-print-directory PNR=$(PNR_CROSS) pnr-cross-steps
pnr-cross-steps:
	$(call pnr_step,cross_units,$(PNR_CROSS)/sta/units.log,$(PYTHON) pnr/cross_units.py \
	  --boxes $(PNR_CROSS)/synth/ref.v.boxes --out $(PNR_CROSS)/sta $(PNR_CROSS_UNITS))
	$(call pnr_step,cross_timing,$(PNR_CROSS)/sta/timing.log,$(PNR_CROSS_STA))

# -----------------------------------------------------------------------------
# pnr-check: read the results, write the summary, fail on any miss
# -----------------------------------------------------------------------------
PNR_SUMMARY := $(PNR)/summary.txt

# What the summary holds: a unit its layout, the top its gate-level benches,
# and its layout when laid out whole, else each unit's summary.
PNR_CHECK_LAYOUT := $(if $(or $(PNR_UNIT),$(filter whole,$(PNR_LAYOUT))),1)
PNR_CHECK_GL     := $(if $(PNR_UNIT),,1)
PNR_CHECK_UNITS  := $(if $(PNR_UNIT),,$(filter units,$(PNR_LAYOUT)))

# Steps that must each have one line with exit code 0 in steps.txt
PNR_CHECK_STEPS  := $(if $(PNR_CHECK_LAYOUT),synth layout wiring reference eqcheck) \
                    $(if $(PNR_CHECK_UNITS),budgets synth) $(if $(PNR_CHECK_GL),gl_smoke gl_reset run)
PNR_CROSS_STEPS  := cross_reference cross_synth cross_units cross_timing

# Results of the top that must be newer than the run's unit list
PNR_CHECK_FRESH  := $(PNR)/steps.txt $(PNR)/synth/gatesyn.log $(PNR_GL)/smoke.log $(PNR_GL)/reset.log \
                    $(if $(PNR_CHECK_LAYOUT),$(addprefix $(PNR_RESULTS)/6_final.,v sdc spef) \
                    $(PNR_REPORTS)/6_corners.rpt $(PNR)/wiring.log $(PNR_EQ)/report.json)

# Value of a metric of the flow's JSON logs, or nothing.
pnr_metric = sed -n 's/^[[:space:]]*"$(1)": *\([-0-9.e+]*\),*$$/\1/p' $(2) 2>/dev/null | tail -n 1

# -----------------------------------------------------------------------------
# Constraints as set: an SDC evaluated against the ports of a netlist
# -----------------------------------------------------------------------------
# tclsh sdc_list.tcl SDC NETLIST TOP writes one sorted line for each port
# bit, clock, uncertainty, port delay (by bit, min or max, rise or fall and
# clock) and any other command, and for each name that matches no port or
# clock. Two files that list alike set the same constraints, however they
# are written, so the routed SDC is compared with syn/gbk_top.sdc this way.
define PNR_SDC_LIST_SCRIPT
lassign $argv sdc_file netlist top

# Port bits of the top module
set bits {}
set buses {}
set port_dir {}
set file [open $netlist]
set inside 0
while {[gets $file line] >= 0} {
  if {!$inside} {
    set inside [regexp "^\\s*module\\s+${top}\[\\s(;#\]" $line]
    continue
  }
  if {[regexp {^\s*endmodule\M} $line]} {
    break
  }
  if {![regexp {^\s*(input|output|inout)\s+(?:wire\s+)?(?:\[(-?\d+):(-?\d+)\]\s*)?([^;]*);} \
          $line -> direction msb lsb names]} {
    continue
  }
  foreach name [split $names ,] {
    set name [string trim $name]
    if {$msb eq ""} {
      dict set port_dir $name $direction
      lappend bits $name
      continue
    }
    set members {}
    for {set i [expr {min($msb, $lsb)}]} {$i <= max($msb, $lsb)} {incr i} {
      dict set port_dir "$name\[$i\]" $direction
      lappend members "$name\[$i\]"
    }
    dict set buses $name $members
    lappend bits {*}$members
  }
}
close $file
if {[llength $bits] == 0} {
  puts stderr "no ports of module $top in $netlist"
  exit 1
}

# Constraint commands, each recording what it sets
set sdc [interp create]
foreach name {bits buses port_dir} {
  $sdc eval [list set ::$name [set $name]]
}
$sdc eval {
  set clocks {}
  set clock_ports {}
  set uncertainty {}
  set delays {}
  set other {}
  set unmatched {}

  proc figure {value} {
    format %.4f $value
  }

  proc flat {args} {
    set out {}
    foreach arg $args {
      lappend out {*}$arg
    }
    return $out
  }

  # Names as the STA matches them: a bit, a whole bus, or a pattern with
  # * and ? in which brackets stand for themselves
  proc get_ports {args} {
    set found {}
    foreach pattern [flat {*}[lsearch -all -inline -not -glob $args -*]] {
      if {[dict exists $::port_dir $pattern]} {
        lappend found $pattern
        continue
      }
      if {[dict exists $::buses $pattern]} {
        lappend found {*}[dict get $::buses $pattern]
        continue
      }
      set hits {}
      if {[regexp {[*?]} $pattern]} {
        set glob [string map {\\ \\\\ [ \\[ ] \\]} $pattern]
        foreach bit $::bits {
          if {[string match $glob $bit]} {
            lappend hits $bit
          }
        }
        dict for {bus members} $::buses {
          if {[string match $glob $bus]} {
            lappend hits {*}$members
          }
        }
      }
      if {[llength $hits] == 0} {
        lappend ::unmatched "port $pattern"
      }
      lappend found {*}$hits
    }
    lsort -unique $found
  }

  proc get_clocks {args} {
    set found {}
    foreach pattern [flat {*}[lsearch -all -inline -not -glob $args -*]] {
      set hits [lsearch -all -inline -glob [dict keys $::clocks] $pattern]
      if {[llength $hits] == 0} {
        lappend ::unmatched "clock $pattern"
      }
      lappend found {*}$hits
    }
    return $found
  }

  proc all_clocks {} {
    dict keys $::clocks
  }

  proc all_inputs {args} {
    lmap bit $::bits {
      if {[dict get $::port_dir $bit] ne "input"
          || ("-no_clocks" in $args && $bit in $::clock_ports)} continue
      set bit
    }
  }

  proc all_outputs {args} {
    lmap bit $::bits {
      if {[dict get $::port_dir $bit] ne "output"} continue
      set bit
    }
  }

  proc delete_from_list {list objects} {
    lmap item $list {
      if {$item in $objects} continue
      set item
    }
  }

  proc create_clock {args} {
    set name ""
    set period ""
    set waveform ""
    set sources {}
    for {set i 0} {$i < [llength $args]} {incr i} {
      switch -- [lindex $args $i] {
        -name     { set name [lindex $args [incr i]] }
        -period   { set period [lindex $args [incr i]] }
        -waveform { set waveform [lindex $args [incr i]] }
        -add      {}
        default   { lappend sources {*}[lindex $args $i] }
      }
    }
    if {$name eq ""} {
      set name [lindex $sources 0]
    }
    if {$waveform eq ""} {
      set waveform [list 0 [expr {$period / 2.0}]]
    }
    dict set ::clocks $name "period [figure $period] waveform [join [lmap edge $waveform {
      figure $edge }]] sources [join [lsort $sources]]"
    lappend ::clock_ports {*}$sources
    return $name
  }

  proc set_clock_uncertainty {args} {
    set checks {}
    set rest {}
    foreach arg $args {
      switch -- $arg {
        -setup  { lappend checks setup }
        -hold   { lappend checks hold }
        default { lappend rest $arg }
      }
    }
    if {[llength $rest] != 2 || [string match -* [lindex $rest 1]]} {
      lappend ::other "set_clock_uncertainty $args"
      return
    }
    lassign $rest value objects
    if {[llength $checks] == 0} {
      set checks {setup hold}
    }
    foreach clock [flat $objects] {
      foreach check $checks {
        dict set ::uncertainty "$clock $check" [figure $value]
      }
    }
  }

  # A delay without -add_delay replaces those set before on the port, of
  # any clock; with it, that of the same clock alone.
  proc port_delay {direction arguments} {
    set clock {}
    set ends {}
    set edges {}
    set add 0
    set rest {}
    for {set i 0} {$i < [llength $arguments]} {incr i} {
      set arg [lindex $arguments $i]
      switch -- $arg {
        -clock         { lappend clock [lindex $arguments [incr i]] }
        -reference_pin { lappend clock reference [lindex $arguments [incr i]] }
        -clock_fall -
        -level_sensitive -
        -network_latency_included -
        -source_latency_included { lappend clock [string range $arg 1 end] }
        -max           { lappend ends max }
        -min           { lappend ends min }
        -rise          { lappend edges rise }
        -fall          { lappend edges fall }
        -add_delay     { set add 1 }
        default        { lappend rest $arg }
      }
    }
    if {[llength $rest] != 2} {
      lappend ::other "set_${direction}_delay $arguments"
      return
    }
    lassign $rest value objects
    if {[llength $ends] == 0} {
      set ends {min max}
    }
    if {[llength $edges] == 0} {
      set edges {rise fall}
    }
    set clock [join $clock :]
    foreach port [flat $objects] {
      foreach end $ends {
        foreach edge $edges {
          set key "$direction $port $end $edge"
          if {!$add || ![dict exists $::delays $key]} {
            dict set ::delays $key {}
          }
          dict set ::delays $key $clock [figure $value]
        }
      }
    }
  }

  proc set_input_delay {args} {
    port_delay input $args
  }

  proc set_output_delay {args} {
    port_delay output $args
  }

  # The flow propagates the clock once the tree is built, and lays out the
  # reset net as an ordinary one, so neither line is compared.
  proc current_design {args} {}
  proc set_propagated_clock {args} {}
  proc set_ideal_network {args} {}

  proc unknown {args} {
    lappend ::other [join $args]
    return
  }
}

# One sorted line for each thing set
$sdc eval [list source $sdc_file]
set lines {}
foreach bit $bits {
  lappend lines "port [dict get $port_dir $bit] $bit"
}
dict for {name clock} [$sdc eval {set clocks}] {
  lappend lines "clock $name $clock"
}
dict for {key value} [$sdc eval {set uncertainty}] {
  lappend lines "uncertainty $key $value"
}
dict for {key value} [$sdc eval {set delays}] {
  dict for {clock figure} $value {
    lappend lines "delay $key $clock $figure"
  }
}
foreach command [$sdc eval {set other}] {
  lappend lines "command $command"
}
foreach pattern [lsort -unique [$sdc eval {set unmatched}]] {
  lappend lines "unmatched $pattern"
}
puts [join [lsort $lines] \n]
endef
export PNR_SDC_LIST_TCL = $(value PNR_SDC_LIST_SCRIPT)

pnr-check:
	@set -u; fail=0; s=$(PNR_SUMMARY); : > $$s; \
	note() { printf '%-24s %s\n' "$$1" "$$2" >> $$s; }; \
	bad() { fail=1; note "$$1" "FAIL: $$2"; }; \
	num() { [[ "$$1" =~ ^-?[0-9]+(\.[0-9]+)?([eE][-+]?[0-9]+)?$$ ]]; }; \
	less() { awk -v a="$$1" -v b="$$2" 'BEGIN { exit !(a < b) }'; }; \
	beyond() { awk -v w="$$1" -v p="$$2" 'BEGIN { exit !(w > p || -w > p) }'; }; \
	period=; \
	\
	steps() { \
	  local label=$$1 file=$$2 step count rc missing= failed=; shift 2; \
	  for step in "$$@"; do \
	    count=$$(grep -c "^$$step " $$file 2>/dev/null); rc=$$(awk -v s=$$step '$$1 == s { print $$2 }' $$file 2>/dev/null); \
	    if [ "$${count:-0}" = 0 ]; then missing="$$missing $$step"; \
	    elif [ "$$count" != 1 ] || [ "$$rc" != 0 ]; then failed="$$failed $$step=$$(echo $$rc | tr ' ' ,)"; fi; \
	  done; \
	  if [ -n "$$missing$$failed" ]; then \
	    bad "$$label" "$${failed:+exit codes$$failed}$${failed:+$${missing:+, }}$${missing:+no line for$$missing} in $$file"; \
	  else note "$$label" "$$* exit 0"; fi; \
	}; \
	stale() { local ref=$$1 file out=; shift; for file in "$$@"; do [ -e $$file ] && [ $$file -nt $$ref ] || out="$$out $$file"; done; echo $$out; }; \
	\
	slack() { \
	  local label=$$1 ws=$$2 tns=$$3 where=$$4 text=$$5; \
	  if [ "$$ws" = none ]; then bad "$$label" "no timed path in $${where##*/}"; \
	  elif ! num "$$ws" || ! num "$$tns"; then bad "$$label" "no slack in $${where##*/}"; \
	  elif ! num "$$period"; then bad "$$label" "WNS $$ws ps, and no clock period to bound it"; \
	  elif beyond "$$ws" "$$period"; then bad "$$label" "WNS $$ws ps, beyond the clock period of $$period ps, so no path was timed"; \
	  elif less "$$ws" 0 || less "$$tns" 0; then bad "$$label" "WNS $$ws ps$$text"; \
	  else note "$$label" "WNS $$ws ps$$text"; fi; \
	}; \
	\
	async() { \
	  local label=$$1 file=$$2 pins= tied= timed= recovery= removal=; \
	  read pins tied timed recovery removal < <(sed -n 's/^async_pins \([0-9]*\) tied \([0-9]*\) timed \([0-9]*\) recovery_slack \(\S*\) removal_slack \(\S*\)$$/\1 \2 \3 \4 \5/p' $$file 2>/dev/null); \
	  if ! num "$${pins:-x}"; then bad "$$label" "no recovery and removal line in $$file"; \
	  elif [ $$(( pins - tied )) != "$$timed" ]; then bad "$$label" "$$timed of $$(( pins - tied )) set and clear pins timed"; \
	  elif [ "$$timed" = 0 ]; then note "$$label" "none of $$pins pins to time ($$tied tied off)"; \
	  elif less "$$recovery" 0 || less "$$removal" 0; then bad "$$label" "recovery $$recovery ps, removal $$removal ps"; \
	  else note "$$label" "$$timed timed ($$tied tied off), recovery $$recovery ps, removal $$removal ps"; fi; \
	}; \
	\
	setup_findings() { \
	  local label=$$1 file=$$2 details=$$3 count listed; \
	  count=$$(sed -n 's/^check_setup findings \([0-9]*\)$$/\1/p' $$file 2>/dev/null); \
	  listed=$$([ -f $$details ] && grep -v -E '^\[(INFO|WARNING) [A-Z]+-[0-9]+\]' $$details | grep -c -v '^[[:space:]]*$$'); \
	  if ! num "$${count:-x}" || ! num "$${listed:-x}"; then bad "$$label" "no check_setup count in $$file, or no $$details"; \
	  elif [ "$$count" != "$$listed" ]; then bad "$$label" "$${file##*/} counts $$count findings, $${details##*/} lists $$listed lines"; \
	  elif [ "$$count" != 0 ]; then \
	    bad "$$label" "$$(grep -E '^Warning' $$details | head -n 3 | sed 's/^Warning: //' | paste -s -d ' ') ($$details)"; \
	  else note "$$label" "none: every port delayed, every register clocked and endpoint timed, no loop"; fi; \
	}; \
	\
	synth_log() { \
	  local label=$$1 log=$$2; \
	  if [ ! -s $$log ]; then bad "$$label" "no log $$log"; \
	  elif grep -q -E 'SDC-00[26]|\[FLOW-042\]' $$log; then \
	    bad "$$label" "constraints not applied, or the clock relaxed: $$(grep -m 1 -E 'SDC-00[26]|\[FLOW-042\]' $$log | cut -c 1-100)"; \
	  else note "$$label" "every constraint applied, the clock as set"; fi; \
	}; \
	\
	sim() { \
	  local label=$$1 log=$$2 errors passed; \
	  errors=$$(grep -m 1 -E 'TEST FAILED|%Error|%Fatal|ERROR:|Error:|FATAL:|Fatal:|error:' $$log 2>/dev/null); \
	  passed=$$(grep -m 1 -E '^TEST PASSED\b.*\bchecks=[1-9]' $$log 2>/dev/null); \
	  if [ ! -s $$log ]; then bad "$$label" "no log $$log"; \
	  elif [ -n "$$errors" ]; then bad "$$label" "$$(echo "$$errors" | cut -c 1-100) ($$log)"; \
	  elif [ -z "$$passed" ]; then bad "$$label" "no TEST PASSED line with checks above 0 ($$log)"; \
	  else note "$$label" "$$passed"; fi; \
	}; \
	\
	list_script=$(PNR)/sdc_list.tcl; printf '%s\n' "$$PNR_SDC_LIST_TCL" > $$list_script; \
	sdc_list() { env -u GBK_SYNTH_MARGIN $${4:+GBK_PORT_BUDGET=$$4} tclsh $$list_script $$1 $$2 $$3 > $$5 2> $$5.err; }; \
	describe() { awk '$$1 == "clock" { printf "%s%s period %s ps", sep, $$2, $$4; sep = ", " } \
	  $$1 == "uncertainty" { printf "%s%s %s uncertainty %s ps", sep ? sep : "no clock, ", $$2, $$3, $$4; sep = ", " } \
	  END { if (!sep) printf "no clock" }' $$1; }; \
	constraints() { \
	  local prefix=$$1 sdc=$$2 netlist=$$3 top=$$4 budget=$$5 out=$$6 ins outs missing names; \
	  local expected=$$out.expected.txt routed=$$out.routed.txt diffs=$$out.diff.txt; \
	  period=; \
	  if ! sdc_list $(SDC) $$netlist $$top "$$budget" $$expected; then \
	    for label in clock port_delays constraints; do bad $$prefix$$label "$(SDC) not read against $$netlist: $$(head -c 100 $$expected.err)"; done; return; fi; \
	  if ! sdc_list $$sdc $$netlist $$top "" $$routed; then \
	    for label in clock port_delays constraints; do bad $$prefix$$label "$$sdc not read: $$(head -c 100 $$routed.err)"; done; return; fi; \
	  period=$$(awk '$$1 == "clock" && $$2 == "i_clk" { print $$4 }' $$expected); \
	  if [ "$$(grep -E '^(clock|uncertainty) ' $$expected)" != "$$(grep -E '^(clock|uncertainty) ' $$routed)" ] || ! num "$${period:-x}"; then \
	    bad $${prefix}clock "$$(describe $$routed) in $${sdc##*/}, where $(SDC) sets $$(describe $$expected)"; \
	  else note $${prefix}clock "$$(describe $$routed), as $(SDC) sets"; fi; \
	  read ins outs missing names < <(awk ' \
	    $$1 == "clock" { for (i = 3; i <= NF; i++) if ($$i == "sources") while (++i <= NF) clock[$$i] = 1 } \
	    $$1 == "delay" { delayed[$$3 " " $$4 " " $$5] = 1 } \
	    $$1 == "port" { direction[$$3] = $$2 } \
	    END { for (port in direction) { if (port in clock) continue; \
	            if (direction[port] == "input") ins++; else outs++; \
	            if (!((port " min rise") in delayed && (port " min fall") in delayed && \
	                  (port " max rise") in delayed && (port " max fall") in delayed)) { \
	              if (++missing <= 3) names = names (names ? "," : "") port } } \
	          print ins + 0, outs + 0, missing + 0, names }' $$routed); \
	  if [ $$(( ins + outs )) = 0 ]; then bad $${prefix}port_delays "no port of $$top in $$netlist"; \
	  elif [ "$$missing" != 0 ]; then \
	    bad $${prefix}port_delays "$$missing of $$(( ins + outs )) ports without a -min or -max delay in $${sdc##*/} ($$names)"; \
	  elif grep -q '^unmatched ' $$routed; then \
	    bad $${prefix}port_delays "$${sdc##*/} names what $${netlist##*/} lacks: $$(grep -m 3 '^unmatched ' $$routed | cut -d ' ' -f 2- | paste -s -d ,)"; \
	  else note $${prefix}port_delays "$$ins inputs and $$outs outputs, each with -min and -max"; fi; \
	  diff $$expected $$routed > $$diffs; \
	  if [ -s $$diffs ]; then \
	    bad $${prefix}constraints "$${sdc##*/} differs from $(SDC) in $$(grep -c '^[<>]' $$diffs) lines, first $$(grep -m 1 '^[<>]' $$diffs | cut -c 1-80) ($$diffs)"; \
	  else note $${prefix}constraints "$${sdc##*/} sets what $(SDC) sets, $$(grep -c '^delay ' $$routed) port delays and $$(grep -c '^command ' $$routed) other commands"; fi; \
	}; \
	\
	note design "$(PNR_TOP) $(strip $(PNR_GENERICS))"; \
	if [ -n "$(PNR_UNIT)" ]; then \
	  budget=$$(sed -n 's/^# next to flip-flops: //p' $(PNR_BUDGET_FILE) 2>/dev/null); \
	  share() { awk -v v="$$1" '$$1 == "set" && $$2 == v { printf "%g %%", 100 * $$3 }' $(SDC); }; \
	  if [ -n "$$budget" ]; then note port_budget "next to flip-flops $$budget; $$(share REG_IN_MAX_SHARE) for such inputs, $$(share REG_OUT_MAX_SHARE) for such outputs, $$(share IN_MAX_SHARE) and $$(share OUT_MAX_SHARE) for the rest"; \
	  else bad port_budget "no port budget ($(PNR_BUDGET_FILE))"; fi; \
	fi; \
	est=$$(sed -n 's/.*\[FLOW-040\].*; \(the clock .*\), by an estimate.*/\1/p' $(PNR)/synth/gatesyn.log 2>/dev/null | tail -n 1); \
	[ -n "$$est" ] && note synth_estimate "$$est"; \
	note layout "$(if $(PNR_UNIT),unit $(PNR_UNIT),$(if $(filter whole,$(PNR_LAYOUT)),whole,unit by unit: $(PNR_UNITS)))"; \
	state=$(PNR_SOURCES)/state.txt; \
	[ -z "$(PNR_UNIT)" ] && [ -f $$state ] && note sources "rtl/ as at $$(head -n 1 $$state), commit $$(sed -n 2p $$state | cut -c1-12) and $$(tail -n +3 $$state | wc -l) files changed"; \
	\
	steps steps $(PNR)/steps.txt $(PNR_CHECK_STEPS); \
	synth_log synth_constraints $(PNR)/synth/gatesyn.log; \
	read exceptions unreasoned first < <(awk 'FNR == 1 { last = "" } \
	  /^[[:space:]]*($(SYNTH_EXCEPTIONS))([[:space:]]|$$)/ { n++; if (last !~ /^[[:space:]]*# Reason:/ && !bad++) where = FILENAME ":" FNR } \
	  NF { last = $$0 } END { print n + 0, bad + 0, where }' syn/*.sdc); \
	if [ "$${unreasoned:-x}" != 0 ]; then bad exceptions "$${unreasoned:-unknown} of $${exceptions:-?} timing exceptions without a # Reason: line above, first at $${first:-?}"; \
	elif [ "$$exceptions" = 0 ]; then note exceptions "none in syn/"; \
	else note exceptions "$$exceptions in syn/, each with a reason"; fi; \
	if [ -z "$(PNR_UNIT)" ]; then \
	  want="$$(printf '%s\n' $(if $(filter whole,$(PNR_LAYOUT)),$(TOP),$(PNR_UNITS)) | sort | paste -s -d ' ')"; \
	  if [ ! -f $(PNR_RUN_UNITS) ]; then bad run_units "no $(PNR_RUN_UNITS), so no run whose results these are"; \
	  elif [ "$$(sort $(PNR_RUN_UNITS) | paste -s -d ' ')" != "$$want" ]; then \
	    bad run_units "the run laid out $$(paste -s -d ' ' $(PNR_RUN_UNITS)), not $$want"; \
	  else note run_units "$$(wc -l < $(PNR_RUN_UNITS)) laid out, run started $$(date -u -r $(PNR_RUN_UNITS) '+%F %T UTC')"; fi; \
	  old=$$(stale $(PNR_RUN_UNITS) $(PNR_CHECK_FRESH)); \
	  if [ -n "$$old" ]; then bad fresh "missing, or older than the run's start: $$old"; \
	  else note fresh "every result newer than the run's start"; fi; \
	fi; \
	\
	if [ -n "$(PNR_CHECK_LAYOUT)" ]; then \
	report=$(PNR_LOGS)/6_report.json; \
	cells=$$($(call pnr_metric,finish__design__instance__count__stdcell,$$report)); \
	area=$$($(call pnr_metric,finish__design__instance__area__stdcell,$$report)); \
	util=$$($(call pnr_metric,finish__design__instance__utilization,$$report)); \
	fills=$$($(call pnr_metric,finish__design__instance__count__class:fill_cell,$$report)); \
	if num "$$cells" && num "$$area" && num "$$util"; then \
	  note cells "$$cells standard cells, taps included ($$fills fill cells apart)"; \
	  note area_um2 "$$area"; note utilization "$$util"; \
	else bad layout "no cell count, area or utilization in $$report"; fi; \
	\
	sdc=$(PNR_RESULTS)/6_final.sdc; net=$(PNR_RESULTS)/6_final.v; \
	constraints "" $$sdc $$net $(PNR_TOP) "$(PNR_BUDGET_FILE)" $(PNR)/sdc; \
	timed=$(PNR_REPORTS)/6_timed.sdc; \
	if [ ! -s $$timed ]; then bad timed_constraints "no $$timed"; \
	elif ! sdc_list $$timed $$net $(PNR_TOP) "" $(PNR)/sdc.timed.txt; then bad timed_constraints "$$timed not read: $$(head -c 100 $(PNR)/sdc.timed.txt.err)"; \
	elif ! cmp -s $(PNR)/sdc.routed.txt $(PNR)/sdc.timed.txt; then \
	  bad timed_constraints "the corners were timed with constraints other than those of 6_final.sdc ($$(diff $(PNR)/sdc.routed.txt $(PNR)/sdc.timed.txt | grep -c '^[<>]') lines differ)"; \
	else note timed_constraints "the corners were timed with the constraints of 6_final.sdc"; fi; \
	if cmp -s $(PNR_RESULTS)/1_2_yosys.sdc $(SDC); then note layout_sdc "1_2_yosys.sdc is $(SDC)"; \
	else bad layout_sdc "the layout did not start from $(SDC) ($(PNR_RESULTS)/1_2_yosys.sdc)"; fi; \
	\
	corners=$(PNR_REPORTS)/6_corners.rpt; \
	for c in "WC setup" "WC hold" "BC setup" "BC hold"; do \
	  set -- $$c; \
	  line=$$(grep -E "^corner $$1 +$$2 +worst_slack" $$corners 2>/dev/null); \
	  ws=$$(echo "$$line" | awk '{print $$5}'); tns=$$(echo "$$line" | awk '{print $$7}'); \
	  if [ -z "$$line" ]; then bad "$$1 $$2" "no line in $${corners##*/}"; \
	  elif [ "$$(echo "$$line" | wc -l)" != 1 ]; then bad "$$1 $$2" "$$(echo "$$line" | wc -l) lines in $${corners##*/}"; \
	  else slack "$$1 $$2" "$$ws" "$$tns" "$$corners" ", TNS $$tns ps"; fi; \
	done; \
	\
	read nets unrouted < <(sed -n 's/^nets \([0-9]*\) unrouted \([0-9]*\)$$/\1 \2/p' $$corners 2>/dev/null); \
	if ! num "$${unrouted:-x}"; then bad routing "no net count in $$corners"; \
	elif [ "$$unrouted" != 0 ]; then bad routing "$$unrouted of $$nets nets unrouted"; \
	else note routing "all $$nets nets routed"; fi; \
	faults=$$(sed -n 's/^wiring_faults \([0-9]*\)$$/\1/p' $(PNR)/wiring.log 2>/dev/null); \
	if ! num "$${faults:-x}"; then bad wiring "no fault count in $(PNR)/wiring.log"; \
	elif [ "$$faults" != 0 ]; then bad wiring "$$faults opens, dead ends, rings or joints ($(PNR)/wiring.log)"; \
	else note wiring "no open, dead end, ring or joint"; fi; \
	\
	route_json=$(PNR_LOGS)/5_2_route.json; drc_file=$(PNR_REPORTS)/5_route_drc.rpt; \
	drc=$$($(call pnr_metric,detailedroute__route__drc_errors,$$route_json)); \
	uncounted=$$($(call pnr_metric,detailedroute__route__drc_errors_not_counted,$$route_json)); \
	drc_rpt=$$([ -f $$drc_file ] && awk 'tolower($$0) ~ /^ *violation type/ {n++} END{print n+0}' $$drc_file); \
	if [ ! -f $$route_json ]; then bad router_drc "no $$route_json"; \
	elif ! num "$$drc"; then bad router_drc "no DRC count in $$route_json"; \
	elif [ ! -f $$drc_file ]; then bad router_drc "no $$drc_file"; \
	elif [ "$$drc" != "$$drc_rpt" ]; then bad router_drc "$${route_json##*/} counts $$drc violations, $${drc_file##*/} lists $$drc_rpt"; \
	elif [ "$$drc" != 0 ]; then bad router_drc "$$drc violations"; \
	elif num "$$uncounted" && [ "$$uncounted" != 0 ]; then bad router_drc "0 violations counted, $$uncounted not counted"; \
	else note router_drc "0 violations"; fi; \
	antennas=$$($(call pnr_metric,detailedroute__antenna__violating__nets,$$route_json)); \
	if ! num "$$antennas"; then bad router_antennas "no antenna count in $$route_json"; \
	elif [ "$$antennas" != 0 ]; then bad router_antennas "$$antennas nets with antenna violations"; \
	else note router_antennas "0 nets with antenna violations"; fi; \
	\
	if [ -s $(PNR_RESULTS)/6_final.spef ] && grep -q '^read .*/6_final\.spef' $(PNR_LOGS)/6_report.log 2>/dev/null && \
	   ! grep -q 'Falling back to global route-based estimates' $(PNR_LOGS)/6_report.log; then \
	  note parasitics "extracted, 6_final.spef read before the corners were timed"; \
	else bad parasitics "no 6_final.spef, or the corners were timed without it ($(PNR_LOGS)/6_report.log)"; fi; \
	\
	async async_pins $$corners; \
	setup_findings check_setup $$corners $(PNR_REPORTS)/6_check_setup.rpt; \
	\
	eq_report=$(PNR_EQ)/report.json; \
	eq=$$(awk '$$1 == "eqcheck" { rc = $$2 } END { print rc }' $(PNR)/steps.txt 2>/dev/null); \
	verdict=$$(sed -n 's/.*"verdict":"\([A-Z_]*\)".*/\1/p' $$eq_report 2>/dev/null | head -n 1); \
	code=$$(sed -n 's/.*"exit_code":\([0-9]*\).*/\1/p' $$eq_report 2>/dev/null | head -n 1); \
	compared=$$(sed -n 's/.*"compare_points_compared":\([0-9]*\).*/\1/p' $$eq_report 2>/dev/null | head -n 1); \
	comparable=$$(sed -n 's/.*"compare_points_comparable":\([0-9]*\).*/\1/p' $$eq_report 2>/dev/null | head -n 1); \
	if [ "$$eq" != 0 ]; then bad equivalence "exit $${eq:-none}, see $(PNR_EQ)/run.log"; \
	elif ! cmp -s $(PNR_EQ)/in/routed.v $$net; then bad equivalence "exit 0, but the netlist proved ($(PNR_EQ)/in/routed.v) is not 6_final.v"; \
	elif [ "$$verdict" != EQUIVALENT ] || [ "$$code" != 0 ] || ! [ "$${compared:-0}" -gt 0 ] || [ "$$compared" != "$$comparable" ]; then \
	  bad equivalence "exit 0, but $$eq_report gives $${verdict:-no verdict}, exit code $${code:-none}, $${compared:-no} of $${comparable:-no} points compared"; \
	else note equivalence "equivalent (exit 0), routed netlist against RTL, $$compared points compared"; fi; \
	fi; \
	\
	if [ -n "$(PNR_CHECK_UNITS)" ]; then \
	  cells=$$(awk '$$3 == "cells" {print $$1; exit}' $(PNR)/synth/cells.txt 2>/dev/null); \
	  if num "$${cells:-x}"; then note synth_cells "$$cells cells, the whole block as synthesized"; \
	  else bad synth_cells "no cell count in $(PNR)/synth/cells.txt"; fi; \
	  for unit in $(PNR_UNITS); do \
	    unit_dir=$(PNR)/units/$$unit; unit_summary=$$unit_dir/summary.txt; \
	    results=$$unit_dir/orfs/results/asap7/gbk_$${unit}_s$(PNR_SYMBOLS)/base; \
	    reports=$$unit_dir/orfs/reports/asap7/gbk_$${unit}_s$(PNR_SYMBOLS)/base; \
	    if [ ! -s $$unit_summary ]; then bad "$$unit" "no summary ($$unit_summary)"; continue; fi; \
	    while IFS= read -r line; do printf '%-14s %s\n' "$$unit" "$$line" >> $$s; done < $$unit_summary; \
	    result=$$(awk 'END { print ($$1 == "result" ? $$2 : "missing") }' $$unit_summary); \
	    [ "$$result" = pass ] || bad "$$unit" "the unit's summary ends in result $$result, not result pass"; \
	    old=$$(stale $(PNR_RUN_UNITS) $$unit_summary $$unit_dir/steps.txt $$unit_dir/wiring.log $$unit_dir/eq/report.json \
	      $$results/6_final.v $$results/6_final.sdc $$results/6_final.spef $$reports/6_corners.rpt $$reports/6_check_setup.rpt); \
	    [ -z "$$old" ] || bad "$$unit" "results missing, or older than the run's start: $$(echo $$old | sed "s|$$unit_dir/||g")"; \
	  done; \
	fi; \
	\
	if [ -n "$(PNR_CHECK_UNITS)" ]; then \
	  rpt=$(PNR_CROSS)/sta/crossing.rpt; \
	  steps cross_steps $(PNR_CROSS)/steps.txt $(PNR_CROSS_STEPS); \
	  synth_log cross_synth_constraints $(PNR_CROSS)/synth/gatesyn.log; \
	  old=$$(stale $(PNR_RUN_UNITS) $(PNR_CROSS)/steps.txt $(PNR_CROSS)/synth/cells.txt $(PNR_CROSS)/synth/ref.v.boxes \
	    $$rpt $(PNR_CROSS)/sta/check_setup.rpt $(PNR_CROSS)/sta/block.sdc); \
	  for unit in $(PNR_UNITS); do \
	    results=$(PNR)/units/$$unit/orfs/results/asap7/gbk_$${unit}_s$(PNR_SYMBOLS)/base; \
	    for file in $$results/6_final.v $$results/6_final.spef; do \
	      [ -f $$file ] && [ $$rpt -nt $$file ] || old="$$old $$unit"; \
	    done; \
	  done; \
	  if [ -n "$$old" ]; then bad cross_fresh "missing, or older than the run's start or a unit's layout: $$(echo $$old | tr ' ' '\n' | uniq | paste -s -d ' ')"; \
	  else note cross_fresh "newer than the run's start and every unit's layout"; fi; \
	  read key missing names < <(grep '^units_missing ' $$rpt 2>/dev/null); \
	  if ! num "$${missing:-x}"; then bad cross_units "no unit count in $$rpt"; \
	  elif [ "$$missing" != 0 ]; then bad cross_units "$$missing units timed as empty boxes: $$names"; \
	  else note cross_units "$$(sed -n 's/^unit_instances \([0-9]*\) boundary_pins \([0-9]*\)$$/\1 unit instances, \2 boundary pins/p' $$rpt)"; fi; \
	  read key k1 unannotated k2 loaded k3 partial < <(grep '^parasitics ' $$rpt 2>/dev/null); \
	  read_warnings=$$(grep -c -E '^\[WARNING STA-(3280|3192|1647|1654)\]' $(PNR_CROSS)/sta/timing.log 2>/dev/null); \
	  if ! num "$${partial:-x}" || ! num "$${loaded:-x}" || ! num "$${unannotated:-x}"; then bad cross_parasitics "no annotation count in $$rpt"; \
	  elif [ "$$partial" != 0 ] || [ "$$loaded" != 0 ]; then \
	    bad cross_parasitics "$$partial drivers whose parasitics miss a load, $$loaded with loads and no parasitics"; \
	  elif ! num "$${read_warnings:-x}" || [ "$$read_warnings" != 0 ]; then \
	    bad cross_parasitics "$${read_warnings:-no} warnings of summed, unjoined or unmatched parasitics in $(PNR_CROSS)/sta/timing.log"; \
	  else note cross_parasitics "every load joined to its driver, $$unannotated drivers without parasitics or loads"; fi; \
	  stat=$(PNR_CROSS)/synth/cells.txt; boxes=$(PNR_CROSS)/synth/ref.v.boxes; outside=$(PNR_CROSS)/synth/outside_units.txt; \
	  if [ ! -s $$stat ] || [ ! -s $$boxes ]; then bad cross_logic "no cell list ($$stat) or box list ($$boxes)"; \
	  else \
	  read total boxed tied section sections < <(awk -v out=$$outside 'BEGIN { printf "" > out } \
	    FNR == NR { if ($$1 == "module") { sub(/\(.*/, "", $$2); box[$$2] = 1 } next } \
	    $$1 == "===" { sections++; if (!seen) section = $$2 } \
	    !seen && $$3 == "cells" { seen = 1; total = $$1; next } \
	    seen == 1 && NF == 0 { seen = 2 } \
	    seen == 1 && $$1 ~ /^[0-9]+$$/ { if ($$3 in box) boxed += $$1; else if ($$3 ~ /^TIE(HI|LO)x/) tied += $$1; \
	                                    else print $$1, $$3 > out } \
	    END { if (seen) print total, boxed + 0, tied + 0, section, sections + 0 }' $$boxes $$stat); \
	  loose=$$(awk '{ n += $$1 } END { print n + 0 }' $$outside); \
	  if ! num "$${total:-x}" || [ "$${boxed:-0}" = 0 ]; then bad cross_logic "no cell count or no unit box in $$stat"; \
	  elif [ "$$section" != $(TOP) ] || [ "$$sections" != 1 ]; then \
	    bad cross_logic "$$stat counts $${sections:-no} modules, the first $${section:-unnamed}, where $(TOP) alone is expected"; \
	  elif [ $$(( boxed + tied + loose )) != "$$total" ]; then bad cross_logic "the cell kinds of $$stat do not add up to $$total"; \
	  elif [ "$$loose" != 0 ]; then \
	    bad cross_logic "$$loose of $$total cells lie in no unit (largest kinds $$(sort -rn $$outside | head -n 3 | awk '{ printf "%s%s %s", sep, $$1, $$2; sep = ", " }')), see $$outside"; \
	  else note cross_logic "none, $$boxed unit boxes, $$tied tie cells and wiring alone"; fi; \
	  fi; \
	  constraints cross_ $(PNR_CROSS)/sta/block.sdc $(PNR_CROSS)/sta/top.v $(TOP) "" $(PNR_CROSS)/sta/sdc; \
	  for label in block crossing crossing_reg penable_seq set_ahead_cdr restart_adapt residue_corr \
	               set_ahead_cdr_reg restart_adapt_reg residue_corr_reg; do \
	    for c in "WC setup" "WC hold" "BC setup" "BC hold"; do \
	      set -- $$c; \
	      line=$$(grep -E "^$$label +($$1 +$$2 |no pins)" $$rpt 2>/dev/null); lines=$$(echo "$$line" | wc -l); \
	      set -- $$line; \
	      if [ -z "$$line" ]; then bad "$$label $$c" "no line in $$rpt"; \
	      elif [ "$$lines" != 1 ]; then bad "$$label $$c" "$$lines lines in $$rpt"; \
	      elif [ "$${2:-} $${3:-}" = "no pins" ]; then bad "$$label $$c" "no pins for $${4:-?} in $$rpt"; \
	      elif [ "$${4:-}" = none ]; then bad "$$label $$c" "no timed path in $$rpt"; \
	      elif [ "$${4:-}" != worst_slack ]; then bad "$$label $$c" "no slack in $$rpt: $$line"; \
	      else slack "$$label $$c" "$${5:-x}" 0 "$$rpt" ", $${7:-?} failing endpoints, $${9:-?} $${10:-?} to $${12:-?} $${13:-?}"; fi; \
	    done; \
	  done; \
	  async cross_async_pins $$rpt; \
	  setup_findings cross_check_setup $$rpt $(PNR_CROSS)/sta/check_setup.rpt; \
	fi; \
	\
	if [ -n "$(PNR_CHECK_GL)" ]; then \
	  sim gl_smoke $(PNR_GL)/smoke.log; \
	  sim gl_reset_from_x $(PNR_GL)/reset.log; \
	fi; \
	\
	if [ -n "$(PNR_CHECK_UNITS)" ]; then \
	  $(PYTHON) pnr/layout_table.py --pnr $(PNR) --state $(PNR_SOURCES)/state.txt --target '$(PNR_RUN)' \
	    --out $(PNR)/layout_table.rst $(PNR_UNITS) > /dev/null || bad layout_table "a unit with a failed or missing entry, see $(PNR)/layout_table.rst"; \
	fi; \
	while read step rc secs; do note "runtime $$step" "$$secs s (exit $$rc)"; done < <(cat $(PNR)/steps.txt \
	  $(if $(PNR_CHECK_UNITS),$(PNR_CROSS)/steps.txt) 2>/dev/null); \
	if [ $$fail = 0 ]; then note result pass; else note result FAIL; fi; \
	echo "---- pnr summary ($$s) ----"; cat $$s; \
	if [ -n "$(PNR_CHECK_UNITS)" ]; then echo "---- layout table ($(PNR)/layout_table.rst) ----"; cat $(PNR)/layout_table.rst; fi; \
	if [ $$fail = 0 ]; then echo "pnr: all checks pass"; else echo "pnr: FAILED"; fi; exit $$fail
