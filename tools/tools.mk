# Commands of the team's own tools, included by the top-level Makefile

SYNTH ?= gatesyn
SIM ?= poppy
REQUIRED_TOOLS += $(SYNTH) $(SIM)

# Design rules of one build: no latch, combinational loop, undriven or multiply driven net.
# The macro models are trusted so that the macros stay black boxes, as they are in synthesis.
# A pass needs exit code 0, a run record that says pass, and a log without errors or warnings.
# $(call elab_check,TOP,FILELIST,PARAMETERS,MACRO_MODELS,OUTPUT) writes OUTPUT.log and OUTPUT.json
define elab_check
@mkdir -p $(dir $(5)) && rm -f $(5).log $(5).json
$(SYNTH) --run-record $(5).json lint --top $(1) --rules chip --no-latches $(addprefix --ours ,$(4)) $(addprefix -G ,$(3)) -f $(2) > $(5).log 2>&1 || { cat $(5).log; exit 1; }
@! grep -E '^(ERROR|Warning)' $(5).log
@grep -q '"end": "pass"' $(5).json || { echo "$(5).json: the run record does not say pass"; exit 1; }
endef

# Compile and run a testbench in the simulator, four-state, assertions on; exits non-zero on $error,
# $fatal or a failed assertion, and ends the run at the first of them, as Verilator does.
# Each run takes one thread, because make already runs JOBS of them at once and the simulator's own
# threads cost more CPU time without saving wall time. tools/sim_run.sh starts a run once more if
# the simulator falls back to its slow level.
# $(call sim_run,SOURCES,TOP,SEED)
sim_run = tools/sim_run.sh $(SIM) sim $(1) --top $(2) --seed $(3) --stop-after-errors 1 --threads 1 \
  --build-threads 1

# Options of a sim_run that start the registers and memories of MODULE and below from random
# two-state values drawn from SEED rather than from unknown values
# $(call sim_random_start,SEED,MODULE)
sim_random_start = --two-state=random:$(1) --two-state-module $(2)

# Synthesis, layout and equivalence; the rules are in syn/syn.mk
PNR ?= laypnr
EQCHECK ?= eqcheck
REQUIRED_TOOLS += $(PNR) $(EQCHECK)

# One build of TOP from SOURCE_LIST at the slow corner; OUTPUT gets the netlist, the reference for
# equivalence, the inner stages that guide it, and the reports. KEPT names modules that stay whole,
# BOXES modules that are left as black boxes, PARAMETERS overrides of the top's parameters
# (NAME=VALUE).
# $(call synth_run,TOP,SOURCE_LIST,OUTPUT,KEPT,BOXES,PARAMETERS)
define synth_run
@mkdir -p $(3) && rm -f $(3)/run.json
@echo "synthesis of $(1) in $(3)"
@$(SYNTH) --run-record $(3)/run.json tools/synth.tcl top $(1) list $(2) sdc $(SYN_SDC) out $(3) \
  libs '$(SYN_LIBS)' lefs '$(SYN_LEFS)' dont_use '$(SYN_DONT_USE)' keep '$(4)' blackbox '$(5)' params '$(6)' threads $(JOBS) \
  > $(3)/synth.log 2>&1 || { tail -n 20 $(3)/synth.log; exit 1; }
@grep -q '"end": "pass"' $(3)/run.json || { echo "$(3)/run.json: the run record does not say pass"; exit 1; }
endef

# Cells, area and worst setup slack of a run, by the estimate of the layout
# $(call synth_summary,OUTPUT)
synth_summary = sed -n 's/^Note: \[FLOW-040\] //p' $(1)/synth.log

# Cells and area of each kept module, and the worst setup slack (ideal clock) under each instance of
# the top. The first endpoint of an instance is its worst.
# $(call synth_units,OUTPUT)
define synth_units
@awk '/^=== / { module = $$3 == "hierarchy" ? "whole build" : $$2 } / cells$$/ { printf "%-24s %9d cells %12.1f um2\n", module, $$1, $$2 }' \
  $(1)/cells.txt
@awk '{ end = $$2; slack = $$4; sub(/,$$/, "", end); sub(/,$$/, "", slack); \
  unit = index(end, "/") ? substr(end, 1, index(end, "/") - 1) : "ports of the top"; \
  if (!(unit in seen)) { seen[unit] = 1; printf "%-24s worst setup slack %s ps\n", unit, slack } }' \
  $(1)/endpoints_all.txt
endef

# The stock layout flow on one unit, with the router as the flow's OpenROAD
# $(call pnr_run,UNIT,WORK_FOLDER)
pnr_run = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/$(SYN_CONFIG) \
  DESIGN_NAME=$(1) SYN_BUILD=$(abspath $(SYN_BUILD)) WORK_HOME=$(abspath $(2)) NUM_CORES=$(JOBS) \
  OPENROAD_EXE=$(shell command -v $(PNR)) finish

# A routed netlist against the reference of its synthesis. The checker refuses inputs in its own
# folder and paths through links, so the inputs are copied one folder down. Where the reference
# findings name values that the RTL leaves open (x, undriven, full_case, parallel_case), the
# netlist may take any value there.
# $(call equiv_run,TOP,SYNTH_OUTPUT,NETLIST,OUTPUT)
define equiv_run
@rm -rf $(4) && mkdir -p $(4)/in
@cp $(2)/reference.v $(2)/reference.v.boxes $(4)/in/ && cp $(3) $(4)/in/netlist.v && cp -r $(2)/stages $(4)/in/
@{ echo "input_paths:"; \
  echo "  - ['in/reference.v', 'in/reference.v.boxes']"; \
  echo "  - ['in/netlist.v', 'in/reference.v.boxes']"; \
  echo "verilog_design1_top: '$(1)'"; \
  echo "verilog_design2_top: '$(1)'"; \
  printf "liberty_files: [%s]\n" "$$(printf "'%s', " $(SYN_LIBS) | sed 's/, $$//')"; \
  echo "mode: replace"; \
  grep -qE '^(x|undriven|full_case|parallel_case) ' $(2)/reference.findings \
    && echo "golden_x: dont_care" || echo "golden_x: free"; \
  echo "coarse_cells: true"; \
  echo "clock: ['clk']"; \
  echo "hints: ['in/stages']"; \
  echo "threads: $(JOBS)"; \
  echo "budget_wall_s: 3600"; } > $(4)/job.yaml
cd $(4) && $(EQCHECK) --config job.yaml > eqcheck.log 2>&1 || { tail -n 20 eqcheck.log; exit 1; }
@grep -h 'Verdict' $(4)/eqcheck.log | sed 's/.*Verdict: //' | cut -c1-60
endef

# A netlist against an earlier netlist of the same unit at the same size, register by register
# (mode strict), for a change that should leave the logic as it was. Registers may be renamed. The
# inputs are copied one folder down, as for equiv_run.
# $(call equiv_netlists_run,TOP,EARLIER_NETLIST,NETLIST,OUTPUT)
define equiv_netlists_run
@rm -rf $(4) && mkdir -p $(4)/in
@cp $(2) $(4)/in/earlier.v && cp $(3) $(4)/in/netlist.v
@{ echo "input_paths:"; \
  echo "  - 'in/earlier.v'"; \
  echo "  - 'in/netlist.v'"; \
  echo "verilog_design1_top: '$(1)'"; \
  echo "verilog_design2_top: '$(1)'"; \
  printf "liberty_files: [%s]\n" "$$(printf "'%s', " $(SYN_LIBS) | sed 's/, $$//')"; \
  echo "mode: strict"; \
  echo "clock: ['clk']"; \
  echo "threads: $(JOBS)"; \
  echo "budget_wall_s: 3600"; } > $(4)/job.yaml
cd $(4) && $(EQCHECK) --config job.yaml > eqcheck.log 2>&1 || { tail -n 20 eqcheck.log; exit 1; }
@grep -h 'Verdict' $(4)/eqcheck.log | sed 's/.*Verdict: //' | cut -c1-60
endef

# A synthesized netlist in the simulator: four-state from unknown values, with the cell models'
# specify blocks and timing checks off
# $(call netlist_sim_run,SOURCES,TOP,SEED)
netlist_sim_run = $(SIM) sim -nospecify $(1) --top $(2) --seed $(3) --threads $(JOBS)
