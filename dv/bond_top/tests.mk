# Unit test of the bonded block's coded-output FIFOs and forks, full and layout sizes in Verilator,
# full size in the simulator

TESTS += bond_top

BOND_TOP_SOURCES := $(MACRO_MODELS) -f $(PRIM_LIST) -f $(CHECK_LIST)\
  -f dv/bond_top/tb_bond_streams.f
BOND_TOP_SEEDS := 1 2
BOND_TOP_DIR := $(BUILD)/bond_top
bond_top.full.defines :=
bond_top.layout.defines := +define+HV_LAYOUT

.PHONY: test-bond_top
$(foreach size,full layout, \
  $(eval $(call verilator_model,$(BOND_TOP_DIR)/$(size),tb_bond_streams,$(bond_top.$(size).defines) \
    $(BOND_TOP_SOURCES))) \
  $(foreach seed,$(BOND_TOP_SEEDS), \
    $(eval $(call verilator_test,bond_top,$(size)-verilator-$(seed),$(BOND_TOP_DIR)/$(size),tb_bond_streams,$(seed),))))
$(eval $(call test_run,bond_top,sim-3,,$(call sim_run,$(BOND_TOP_SOURCES),tb_bond_streams,3)))
