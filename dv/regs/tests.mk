# Directed self-check of the register file, full and layout builds in Verilator, full build in the
# simulator

TESTS += regs

# The checker joins here until the shared checker list carries it
REGS_CHECKER := $(if $(shell grep -s hv_regs_checker $(CHECK_LIST)),,\
  rtl/check/hv_regs_checker.sv rtl/check/hv_ecc_regs_checker.sv rtl/check/hv_regs_binds.sv)
REGS_SOURCES := $(MACRO_MODELS) -f $(PRIM_LIST) -f $(CHECK_LIST) $(REGS_CHECKER) -f dv/regs/tb_regs.f
REGS_WAIVERS := dv/regs/tb_regs.vlt
REGS_SEEDS := 1 2
REGS_DIR := $(BUILD)/regs
regs.full.defines :=
regs.layout.defines := +define+HV_LAYOUT

.PHONY: test-regs
$(foreach size,full layout, \
  $(eval $(call verilator_model,$(REGS_DIR)/$(size),tb_regs,$(regs.$(size).defines) $(REGS_WAIVERS) \
    $(REGS_SOURCES))) \
  $(foreach seed,$(REGS_SEEDS), \
    $(eval $(call verilator_test,regs,$(size)-verilator-$(seed),$(REGS_DIR)/$(size),tb_regs,$(seed),))))
$(foreach seed,$(REGS_SEEDS),$(eval $(call test_run,regs,sim-$(seed),,$(call sim_run,$(REGS_SOURCES),tb_regs,$(seed)))))
