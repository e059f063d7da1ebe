# Unit test of the shift network, record expansion and check-node array, in Verilator and in the
# simulator, for the full and the layout build

TESTS += arith

ARITH_SOURCES := rtl/hv_pkg.sv rtl/hv_shift_net.sv rtl/hv_check_expand.sv rtl/hv_cn_array.sv \
  rtl/check/hv_cn_array_checker.sv dv/arith/tb_arith.sv
ARITH_SEEDS := 1 2 3
ARITH_DIR := $(BUILD)/arith
arith.full.defines :=
arith.layout.defines := +define+HV_LAYOUT

.PHONY: test-arith
$(foreach size,full layout, \
  $(eval $(call verilator_model,$(ARITH_DIR)/$(size),tb_arith,$(arith.$(size).defines) $(ARITH_SOURCES))) \
  $(foreach seed,$(ARITH_SEEDS), \
    $(eval $(call verilator_test,arith,$(size)-verilator-$(seed),$(ARITH_DIR)/$(size),tb_arith,$(seed),)) \
    $(eval $(call test_run,arith,$(size)-sim-$(seed),, \
      $(call sim_run,$(arith.$(size).defines) $(ARITH_SOURCES),tb_arith,$(seed))))))
