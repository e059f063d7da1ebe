# Unit test of the shift network, record expansion and check-node array, in Verilator and in the
# simulator, for the full and the layout build

TESTS += arith

ARITH_SOURCES := rtl/hv_pkg.sv rtl/hv_shift_net.sv rtl/hv_check_expand.sv rtl/hv_cn_array.sv \
  rtl/check/hv_cn_array_checker.sv dv/arith/tb_arith.sv
ARITH_SEEDS := 1 2 3
ARITH_DIR := $(BUILD)/arith

# $(call arith_size,NAME,DEFINES)
define arith_size
	$(call verilator_binary,$(2) $(ARITH_SOURCES),tb_arith,$(ARITH_DIR)/$(1)) \
	  > $(ARITH_DIR)/$(1)-build.log 2>&1 || { cat $(ARITH_DIR)/$(1)-build.log; exit 1; }
	for seed in $(ARITH_SEEDS); do \
	  $(call expect_pass,$(call verilator_run,$(ARITH_DIR)/$(1),tb_arith,$$seed),$(ARITH_DIR)/$(1)-verilator-$$seed.log); \
	  $(call expect_pass,$(call sim_run,$(2) $(ARITH_SOURCES),tb_arith,$$seed),$(ARITH_DIR)/$(1)-sim-$$seed.log); \
	done
endef

.PHONY: test-arith
test-arith:
	@mkdir -p $(ARITH_DIR)
	$(call arith_size,full,)
	$(call arith_size,layout,+define+HV_LAYOUT)
	@echo PASS
