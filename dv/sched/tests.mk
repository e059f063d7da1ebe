# Frame scheduler and LLR ingress testbench, in Verilator and in the simulator

TESTS += sched

SCHED_DIR := $(BUILD)/sched
# Only the primitives' checkers: the testbench holds no other unit for the rest to bind to
SCHED_PRIM_CHECKS := rtl/check/hv_ram_1r1w_checker.sv rtl/check/hv_fifo_checker.sv \
  rtl/check/hv_skid_buf_checker.sv rtl/check/hv_prim_binds.sv
SCHED_SOURCES := $(MACRO_MODELS) -f $(PRIM_LIST) $(SCHED_PRIM_CHECKS) -f dv/sched/tb_sched.f
SCHED_OPTIONS_OFF := -GSHORTENING_EN=0 -GSTATS_EN=0
SCHED_FULL_SEEDS := 1 2
SCHED_LAYOUT_SEEDS := 3
sched.full.defines :=
sched.layout.defines := +define+HV_LAYOUT

.PHONY: test-sched
$(foreach size,full layout, \
  $(eval $(call verilator_model,$(SCHED_DIR)/$(size),tb_sched,$(sched.$(size).defines) $(SCHED_SOURCES))))
$(foreach seed,$(SCHED_FULL_SEEDS), \
  $(eval $(call verilator_test,sched,full-verilator-$(seed),$(SCHED_DIR)/full,tb_sched,$(seed),)))
$(foreach seed,$(SCHED_LAYOUT_SEEDS), \
  $(eval $(call verilator_test,sched,layout-verilator-$(seed),$(SCHED_DIR)/layout,tb_sched,$(seed),)))
$(eval $(call test_run,sched,sim-4,,$(call sim_run,$(SCHED_SOURCES),tb_sched,4)))
$(eval $(call test_run,sched,sim-off-5,,$(call sim_run,$(SCHED_OPTIONS_OFF) $(SCHED_SOURCES),tb_sched,5)))

# Input utilization of the full-build runs, as the README quotes it
test-sched:
	@grep -h "^utilization" $(foreach seed,$(SCHED_FULL_SEEDS),$(BUILD)/sched/full-verilator-$(seed).log)
