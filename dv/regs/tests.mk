# Directed self-check of the register file, full and layout builds in Verilator, full build in the
# simulator

TESTS += regs

# The checker joins here until the shared checker list carries it
REGS_CHECKER := $(if $(shell grep -s hv_regs_checker $(CHECK_LIST)),,\
  rtl/check/hv_regs_checker.sv rtl/check/hv_regs_binds.sv)
REGS_SOURCES := $(MACRO_MODELS) -f $(PRIM_LIST) -f $(CHECK_LIST) $(REGS_CHECKER) -f dv/regs/tb_regs.f
REGS_WAIVERS := dv/regs/tb_regs.vlt
REGS_SEEDS := 1 2
REGS_DIR := $(BUILD)/regs

.PHONY: test-regs
test-regs:
	@mkdir -p $(REGS_DIR)
	$(call verilator_binary,$(REGS_WAIVERS) $(REGS_SOURCES),tb_regs,$(REGS_DIR)/full) \
	  > $(REGS_DIR)/full-build.log 2>&1 || { cat $(REGS_DIR)/full-build.log; exit 1; }
	$(call verilator_binary,+define+HV_LAYOUT $(REGS_WAIVERS) $(REGS_SOURCES),tb_regs,$(REGS_DIR)/layout) \
	  > $(REGS_DIR)/layout-build.log 2>&1 || { cat $(REGS_DIR)/layout-build.log; exit 1; }
	for seed in $(REGS_SEEDS); do \
	  $(call expect_pass,$(call verilator_run,$(REGS_DIR)/full,tb_regs,$$seed),$(REGS_DIR)/full-$$seed.log); \
	  $(call expect_pass,$(call verilator_run,$(REGS_DIR)/layout,tb_regs,$$seed),$(REGS_DIR)/layout-$$seed.log); \
	  $(call expect_pass,$(call sim_run,$(REGS_SOURCES),tb_regs,$$seed),$(REGS_DIR)/sim-$$seed.log); \
	done
	@echo PASS
