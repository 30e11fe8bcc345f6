# =============================================================================
# pnr.mk : layout of the 16-symbol build and its sign-off checks
# =============================================================================
# Included by tools/tools.mk, after SYNTH_LIBS, SYNTH_DONT_USE, TOP and SDC.

PNR          := build/pnr
PNR_ABS      := $(abspath $(PNR))
PNR_CONFIG   := $(abspath pnr/config.mk)
PNR_NAME     := $(shell sed -n 's/^export DESIGN_NICKNAME *= *//p' pnr/config.mk)
PNR_WORK     := $(PNR_ABS)/orfs
PNR_RESULTS  := $(PNR_WORK)/results/asap7/$(PNR_NAME)/base
PNR_REPORTS  := $(PNR_WORK)/reports/asap7/$(PNR_NAME)/base
PNR_LOGS     := $(PNR_WORK)/logs/asap7/$(PNR_NAME)/base
PNR_NETLIST  := $(PNR)/synth/$(TOP).v
PNR_STAGES   := $(PNR)/synth/stages
PNR_TIMEOUT  ?= 3600

# The cell models of dv/gl/gl_cells.f are found through $FLOW_HOME
export FLOW_HOME

# Build parameters, for synthesis, the reference and the netlist shell
PNR_SYMBOLS     := 16
PNR_HAS_MLSE    := 1
PNR_HAS_MONITOR := 1
PNR_GENERICS    := -G SYMBOLS=$(PNR_SYMBOLS) -G HAS_MLSE=$(PNR_HAS_MLSE) \
                   -G HAS_MONITOR=$(PNR_HAS_MONITOR)
PNR_GL_DEFINES  := -D GBK_GL_SYMBOLS=$(PNR_SYMBOLS) -D GBK_GL_HAS_MLSE=$(PNR_HAS_MLSE) \
                   -D GBK_GL_HAS_MONITOR=$(PNR_HAS_MONITOR)

# -----------------------------------------------------------------------------
# Synthesis: gatesyn, as `make synth`, with the stages that guide eqcheck
# -----------------------------------------------------------------------------
PNR_GATESYN := gatesyn --top $(TOP) $(PNR_GENERICS) $(addprefix --lib ,$(SYNTH_LIBS)) \
               $(foreach p,$(SYNTH_DONT_USE),--dont-use '$(p)') --sdc $(SDC) \
               --same-polarity --reset i_rst_n --threads $(NPROC) \
               --stages $(PNR_STAGES) --removed $(PNR)/synth/removed.txt \
               --stat $(PNR)/synth/cells.txt -o $(PNR_NETLIST) -f $(FILELIST)

# -----------------------------------------------------------------------------
# Layout: laypnr under OpenROAD-flow-scripts
# -----------------------------------------------------------------------------
# 1_2_yosys.v and .sdc are put in place by hand and given to make as old
# (-o), so the flow starts from gatesyn's netlist and never runs Yosys.
LAYPNR_EXE := $(shell command -v laypnr)
PNR_ORFS := make -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(PNR_CONFIG) \
            WORK_HOME=$(PNR_WORK) FLOW_HOME=$(FLOW_HOME) \
            OPENROAD_EXE=$(LAYPNR_EXE) NUM_CORES=$(NPROC) \
            SYNTH_NETLIST_FILES=$(abspath $(PNR_NETLIST)) \
            -o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc

# -----------------------------------------------------------------------------
# Equivalence: eqcheck of the routed netlist against the RTL
# -----------------------------------------------------------------------------
# eqcheck refuses inputs in its own folder, so they go one folder below.
PNR_EQ     := $(PNR)/eq
PNR_EQ_REF := gatesyn ref --top $(TOP) $(PNR_GENERICS) $(addprefix --lib ,$(SYNTH_LIBS)) \
              --findings $(PNR_EQ)/in/findings.txt -o $(PNR_EQ)/in/ref.v -f $(FILELIST)
PNR_EQ_LIBS := $(shell printf "'%s', " $(SYNTH_LIBS) | sed 's/, $$//')

define PNR_EQ_JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/routed.v', 'in/ref.v.boxes']
verilog_design1_top: '$(TOP)'
verilog_design2_top: '$(TOP)'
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
PNR_GL_SMOKE := $(PNR_GL_SIM) -f dv/gl/gl_top.f $(PNR_GL)/$(TOP)_netlist.v --top gbk_tb_top \
                -G SYMBOLS=$(PNR_SYMBOLS) -G HAS_MLSE=$(PNR_HAS_MLSE) \
                -G HAS_MONITOR=$(PNR_HAS_MONITOR) +TEST=smoke +NAME=gbk_gl_smoke +WORDS=500
PNR_GL_RESET := $(PNR_GL_SIM) -f dv/gl/gl_reset.f $(PNR_GL)/$(TOP)_netlist.v --top gbk_gl_reset_tb

# -----------------------------------------------------------------------------
# Targets
# -----------------------------------------------------------------------------
# Each step runs if its inputs exist and logs its exit code and time to
# $(PNR)/steps.txt; pnr-check then reads the results, and any step that did
# not run leaves a result missing, which fails.
.PHONY: pnr pnr-synth pnr-layout pnr-eqcheck pnr-gl pnr-check

# Runs a step: $(1) name, $(2) log, $(3) command.
define pnr_step
	@start=$$(date +%s); set -o pipefail; \
	( $(3) ) > $(2) 2>&1; rc=$$?; \
	echo "$(1) $$rc $$(( $$(date +%s) - start ))" >> $(PNR)/steps.txt; \
	echo "pnr: $(1) exit $$rc, $$(( $$(date +%s) - start )) s ($(2))"; exit $$rc
endef

pnr:
	@[ -n "$(FLOW_HOME)" ] || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@[ -n "$(LAYPNR_EXE)" ] || { echo "pnr: laypnr is not on PATH"; exit 1; }
	@rm -rf $(PNR) && mkdir -p $(PNR)/synth && : > $(PNR)/steps.txt
	@$(MAKE) --no-print-directory pnr-synth && \
	{ $(MAKE) --no-print-directory pnr-layout && $(MAKE) --no-print-directory pnr-eqcheck; \
	  $(MAKE) --no-print-directory pnr-gl; } ; \
	$(MAKE) --no-print-directory pnr-check

pnr-synth:
	@mkdir -p $(PNR)/synth
	$(call pnr_step,synth,$(PNR)/synth/gatesyn.log,$(PNR_GATESYN))
	@grep -h -E '\[FLOW-04[02]\]' $(PNR)/synth/gatesyn.log || true
	@if grep -q -E 'SDC-00[26]|\[FLOW-042\]' $(PNR)/synth/gatesyn.log || \
	  grep '\[FLOW-040\]' $(PNR)/synth/gatesyn.log | grep -q 'is missed'; then \
	  echo "pnr: synthesis FAILED: constraints not applied, or the clock missed or relaxed"; exit 1; fi

pnr-layout:
	@rm -rf $(PNR_WORK) && mkdir -p $(PNR_RESULTS)
	@cp $(PNR_NETLIST) $(PNR_RESULTS)/1_2_yosys.v && cp $(SDC) $(PNR_RESULTS)/1_2_yosys.sdc
	$(call pnr_step,layout,$(PNR)/layout.log,cd $(PNR) && MAKEFLAGS= timeout $(PNR_TIMEOUT) $(PNR_ORFS))

pnr-eqcheck:
	@rm -rf $(PNR_EQ) && mkdir -p $(PNR_EQ)/in
	@cp $(PNR_RESULTS)/6_final.v $(PNR_EQ)/in/routed.v && cp -r $(PNR_STAGES) $(PNR_EQ)/in/stages
	@echo "$$PNR_EQ_JOB" > $(PNR_EQ)/job.yaml
	$(call pnr_step,reference,$(PNR_EQ)/ref.log,$(PNR_EQ_REF))
	$(call pnr_step,eqcheck,$(PNR_EQ)/run.log,cd $(PNR_EQ) && eqcheck --config job.yaml)

pnr-gl:
	@mkdir -p $(PNR_GL)
	@sed 's/^module $(TOP)(/module $(TOP)_netlist(/' $(PNR_NETLIST) > $(PNR_GL)/$(TOP)_netlist.v
	-$(call pnr_step,gl_smoke,$(PNR_GL)/smoke.log,$(PNR_GL_SMOKE))
	$(call pnr_step,gl_reset,$(PNR_GL)/reset.log,$(PNR_GL_RESET))

# -----------------------------------------------------------------------------
# pnr-check: read the results, write the summary, fail on any miss
# -----------------------------------------------------------------------------
PNR_SUMMARY := $(PNR)/summary.txt

# Value of a metric of the flow's JSON logs, or nothing.
pnr_metric = sed -n 's/^[[:space:]]*"$(1)": *\([-0-9.e+]*\),*$$/\1/p' $(2) | tail -n 1

# A simulation passes as in dv/run_tests.py: exit 0, TEST PASSED with checks, no error.
define pnr_sim_ok
$$(grep -q '^gl_$(1) 0 ' $(PNR)/steps.txt && grep -q -E '^TEST PASSED\b.*\bchecks=[1-9]' $(PNR_GL)/$(1).log && \
  ! grep -q -E '^TEST FAILED|^\s*(%Error|%Fatal|ERROR:|Error:|FATAL:|Fatal:)|error:' $(PNR_GL)/$(1).log && echo pass || echo FAIL)
endef

pnr-check:
	@set -u; fail=0; s=$(PNR_SUMMARY); : > $$s; \
	note() { printf '%-24s %s\n' "$$1" "$$2" >> $$s; }; \
	bad() { fail=1; note "$$1" "FAIL: $$2"; }; \
	num() { [[ "$$1" =~ ^-?[0-9]+(\.[0-9]+)?([eE][-+]?[0-9]+)?$$ ]]; }; \
	\
	note design "$(TOP) SYMBOLS=$(PNR_SYMBOLS) HAS_MLSE=$(PNR_HAS_MLSE) HAS_MONITOR=$(PNR_HAS_MONITOR)"; \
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
	corners=$(PNR_REPORTS)/6_corners.rpt; \
	for c in "WC setup" "WC hold" "BC setup" "BC hold"; do \
	  set -- $$c; \
	  line=$$(grep -E "^corner $$1 +$$2 +worst_slack" $$corners 2>/dev/null); \
	  ws=$$(echo "$$line" | awk '{print $$5}'); tns=$$(echo "$$line" | awk '{print $$7}'); \
	  if ! num "$$ws" || ! num "$$tns"; then bad "$$1 $$2" "no slack in $$corners"; \
	  elif awk -v w=$$ws 'BEGIN{exit !(w < 0)}'; then bad "$$1 $$2" "WNS $$ws ps, TNS $$tns ps"; \
	  else note "$$1 $$2" "WNS $$ws ps, TNS $$tns ps"; fi; \
	done; \
	\
	read nets unrouted < <(sed -n 's/^nets \([0-9]*\) unrouted \([0-9]*\)$$/\1 \2/p' $$corners 2>/dev/null); \
	if ! num "$${unrouted:-x}"; then bad routing "no net count in $$corners"; \
	elif [ "$$unrouted" != 0 ]; then bad routing "$$unrouted of $$nets nets unrouted"; \
	else note routing "all $$nets nets routed"; fi; \
	\
	drc=$$($(call pnr_metric,detailedroute__route__drc_errors,$(PNR_LOGS)/5_2_route.json)); \
	drc_rpt=$$([ -f $(PNR_REPORTS)/5_route_drc.rpt ] && awk 'tolower($$0) ~ /^ *violation type/ {n++} END{print n+0}' $(PNR_REPORTS)/5_route_drc.rpt); \
	if ! num "$$drc" || ! num "$$drc_rpt"; then bad router_drc "no router DRC count"; \
	elif [ "$$drc" != 0 ] || [ "$$drc_rpt" != 0 ]; then bad router_drc "$$drc violations"; \
	else note router_drc "0 violations"; fi; \
	\
	sdc=$(PNR_RESULTS)/6_final.sdc; net=$(PNR_RESULTS)/6_final.v; \
	ins=$$(awk '/^ *input /{ if ($$2 ~ /^\[/) { split($$2, r, /[\[\]:]/); n += r[2]-r[3]+1 } else if ($$2 != "i_clk;") n++ } END{print n+0}' $$net 2>/dev/null); \
	outs=$$(awk '/^ *output /{ if ($$2 ~ /^\[/) { split($$2, r, /[\[\]:]/); n += r[2]-r[3]+1 } else n++ } END{print n+0}' $$net 2>/dev/null); \
	ports_ok=1; \
	for k in "input min $$ins" "input max $$ins" "output min $$outs" "output max $$outs"; do \
	  set -- $$k; \
	  got=$$(grep -E "^set_$${1}_delay .* -$$2 " $$sdc 2>/dev/null | sed 's/.*get_ports {\(.*\)}\].*/\1/' | sort -u | wc -l); \
	  if [ "$$3" = 0 ] || [ "$$got" != "$$3" ]; then ports_ok=0; bad port_delays "$$got of $$3 $$1 ports with a -$$2 delay"; fi; \
	done; \
	[ $$ports_ok = 1 ] && note port_delays "$$ins inputs and $$outs outputs, each with -min and -max"; \
	\
	eq=$$(grep -E '^eqcheck ' $(PNR)/steps.txt | awk '{print $$2}'); \
	if [ "$$eq" = 0 ]; then note eqcheck "equivalent (exit 0), routed netlist against RTL"; \
	else bad eqcheck "exit $${eq:-none}, see $(PNR_EQ)/run.log"; fi; \
	\
	smoke=$(call pnr_sim_ok,smoke); reset=$(call pnr_sim_ok,reset); \
	if [ "$$smoke" = pass ]; then note gl_smoke "$$(grep -m1 '^TEST PASSED' $(PNR_GL)/smoke.log)"; \
	else bad gl_smoke "see $(PNR_GL)/smoke.log"; fi; \
	if [ "$$reset" = pass ]; then note gl_reset_from_x "$$(grep -m1 '^TEST PASSED' $(PNR_GL)/reset.log)"; \
	else bad gl_reset_from_x "see $(PNR_GL)/reset.log"; fi; \
	\
	while read step rc secs; do note "runtime $$step" "$$secs s (exit $$rc)"; done < <(cat $(PNR)/steps.txt 2>/dev/null); \
	echo "---- pnr summary ($$s) ----"; cat $$s; \
	if [ $$fail = 0 ]; then echo "pnr: all checks pass"; else echo "pnr: FAILED"; fi; exit $$fail
