# Frame scheduler and LLR ingress testbench, in Verilator and in the simulator

TESTS += sched

SCHED_DIR := $(BUILD)/sched
# Only the primitives' checkers: the testbench holds no other unit for the rest to bind to
SCHED_PRIM_CHECKS := rtl/check/hv_ram_1r1w_checker.sv rtl/check/hv_fifo_checker.sv \
  rtl/check/hv_skid_buf_checker.sv rtl/check/hv_prim_binds.sv
SCHED_SOURCES := $(MACRO_MODELS) -f $(PRIM_LIST) $(SCHED_PRIM_CHECKS) -f dv/sched/tb_sched.f
SCHED_OPTIONS_OFF := -GSHORTENING_EN=0 -GSTATS_EN=0
SCHED_FULL_SEEDS := 1 2

.PHONY: test-sched
test-sched:
	@mkdir -p $(SCHED_DIR)
	$(call verilator_binary,$(SCHED_SOURCES),tb_sched,$(SCHED_DIR)/full) \
	  > $(SCHED_DIR)/full-build.log 2>&1 || { cat $(SCHED_DIR)/full-build.log; exit 1; }
	$(call verilator_binary,+define+HV_LAYOUT $(SCHED_SOURCES),tb_sched,$(SCHED_DIR)/layout) \
	  > $(SCHED_DIR)/layout-build.log 2>&1 || { cat $(SCHED_DIR)/layout-build.log; exit 1; }
	for seed in $(SCHED_FULL_SEEDS); do \
	  $(call expect_pass,$(call verilator_run,$(SCHED_DIR)/full,tb_sched,$$seed),$(SCHED_DIR)/full-$$seed.log); \
	  grep "^utilization" $(SCHED_DIR)/full-$$seed.log; \
	done
	$(call expect_pass,$(call verilator_run,$(SCHED_DIR)/layout,tb_sched,3),$(SCHED_DIR)/layout-3.log)
	$(call expect_pass,$(call sim_run,$(SCHED_SOURCES),tb_sched,4),$(SCHED_DIR)/sim-4.log)
	$(call expect_pass,$(call sim_run,$(SCHED_OPTIONS_OFF) $(SCHED_SOURCES),tb_sched,5),$(SCHED_DIR)/sim-off-5.log)
	@echo PASS
