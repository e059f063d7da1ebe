# Unit test of the bonded block's two LLR lanes, join and status merge, in Verilator and in the
# simulator, for the full and the layout build, and a lint and design-rule run of the four units alone

TESTS += bond_lane

BOND_LANE_DIR := $(BUILD)/bond_lane
BOND_LANE_CHECKERS := rtl/check/hv_bond_framer_checker.sv rtl/check/hv_bond_llr_lane_checker.sv \
  rtl/check/hv_bond_join_checker.sv rtl/check/hv_bond_status_checker.sv \
  rtl/check/hv_bond_lane_binds.sv
BOND_LANE_SOURCES := $(MACRO_MODELS) -f $(PRIM_LIST) -f $(CHECK_LIST) -f dv/bond_lane/tb_bond_lane.f
BOND_LANE_VERILATOR_SEEDS := 1 2

bond_lane.full.defines :=
bond_lane.full.sim_seed := 3
bond_lane.layout.defines := +define+HV_LAYOUT
bond_lane.layout.sim_seed := 4

.PHONY: test-bond_lane
$(foreach size,full layout, \
  $(eval $(call verilator_model,$(BOND_LANE_DIR)/$(size),tb_bond_lane,$(bond_lane.$(size).defines) \
    $(BOND_LANE_SOURCES))) \
  $(foreach seed,$(BOND_LANE_VERILATOR_SEEDS), \
    $(eval $(call verilator_test,bond_lane,$(size)-verilator-$(seed),$(BOND_LANE_DIR)/$(size),tb_bond_lane,$(seed),))) \
  $(eval $(call test_run,bond_lane,$(size)-sim-$(bond_lane.$(size).sim_seed),, \
    $(call sim_run,$(bond_lane.$(size).defines) $(BOND_LANE_SOURCES),tb_bond_lane,$(bond_lane.$(size).sim_seed)))))

# Lint, format and design rules of the four units on their own, through a wrapper with flat ports
BOND_LANE_FORMAT := rtl/hv_bond_framer.sv rtl/hv_bond_llr_lane.sv rtl/hv_bond_join.sv \
  rtl/hv_bond_status.sv $(BOND_LANE_CHECKERS) $(sort $(wildcard dv/bond_lane/*.sv))

.PHONY: lint-bond_lane elab-bond_lane
lint: lint-bond_lane
elab: elab-bond_lane
lint-bond_lane:
	$(VERIBLE_FORMAT) --verify --inplace $(BOND_LANE_FORMAT)
	for define in "" +define+HV_LAYOUT; do \
	  $(VERILATOR) --lint-only -Wall --quiet $$define --top-module bond_lane_top $(LINT_WAIVERS) \
	    dv/bond_lane/bond_lane.vlt $(MACRO_MODELS) -f dv/bond_lane/bond_lane.f \
	    -f $(CHECK_LIST) $(BOND_LANE_CHECKERS); \
	  $(SLANG) $(SLANG_FLAGS) $$define --top bond_lane_top $(MACRO_MODELS) \
	    -f dv/bond_lane/bond_lane.f -f $(CHECK_LIST) $(BOND_LANE_CHECKERS); \
	done

elab-bond_lane:
	$(call elab_check,bond_lane_top,dv/bond_lane/bond_lane.f,,$(MACRO_MODELS),$(BOND_LANE_DIR)/elab)
	$(call elab_check,bond_lane_top,dv/bond_lane/bond_lane_layout.f,,$(MACRO_MODELS),$(BOND_LANE_DIR)/elab-layout)

# The lane test prints its owed-pair cover points as the top-level runs print theirs, so make
# coverage reads the logs of all six runs and expects the points by name, and a run that stopped
# printing them fails
BOND_LANE_COVER_LOGS = $(foreach size,full layout, \
  $(foreach seed,$(BOND_LANE_VERILATOR_SEEDS),$(BUILD)/bond_lane/$(size)-verilator-$(seed).log) \
  $(BUILD)/bond_lane/$(size)-sim-$(bond_lane.$(size).sim_seed).log)
BOND_LANE_COVER_EXPECTED := status_owed_two_lane0 status_owed_two_lane1 \
  status_owed_two_behind_lane0 status_owed_two_behind_lane1
coverage: COVERAGE_LOGS += $(BOND_LANE_COVER_LOGS)
coverage: COVERAGE_EXPECTED += $(BOND_LANE_COVER_EXPECTED)
