# Top-level testbench of the BCH outer codec: one Verilator model serves every Verilator run, and
# three runs compile in the simulator (random start state, unknown start state, stalls)

TESTS += bch_top

BCH_DIR := $(BUILD)/bch
BCH_LIST := rtl/hv_bch.f
BCH_CHECK_LIST := rtl/check/hv_check_bch.f
BCH_TB_SV := dv/bch/tb_bch_top.sv
BCH_DPI := dv/bch/tb_bch_dpi.cpp dv/bch_model/hv_bch_model.cpp
BCH_SOURCES = $(MACRO_MODELS) -f $(BCH_LIST) -f $(BCH_CHECK_LIST) +incdir+dv/bch $(BCH_TB_SV)
BCH_CFLAGS := -CFLAGS -I$(CURDIR)/dv/bch_model

# Test and seed of every Verilator run
BCH_RUNS := random:1 random:2 lengths:3 errors:4 subcode:5 framing:6 regs:7 reset:8 utilization:9 \
  short:10 encoder:11 hold:12

# Runs in the simulator: from a random start state, from unknown values, and with stalls. They
# carry fewer codewords, because a cycle costs far more there.
BCH_SIM_RUNS := lengths:21 framing:22 random:23
BCH_SIM_ARGS_lengths := $(call sim_random_start,21,hv_bch_top)
BCH_SIM_PLUSARGS_random := +count=40

.PHONY: test-bch_top
$(eval $(call verilator_model,$(BCH_DIR)/verilator,tb_bch_top,$(BCH_SOURCES) $(BCH_CFLAGS) $(BCH_DPI)))

$(foreach run,$(BCH_RUNS),$(eval $(call verilator_test,bch_top,$(subst :,-,$(run)), \
  $(BCH_DIR)/verilator,tb_bch_top,$(word 2,$(subst :, ,$(run))), \
  +test=$(word 1,$(subst :, ,$(run))) +seed=$(word 2,$(subst :, ,$(run))))))

# $(call bch_sim_run,TEST,SEED)
bch_sim_run = $(call test_run,bch_top,sim-$(1)-$(2),, \
  $(call sim_run,$(BCH_SIM_ARGS_$(1)) $(BCH_SOURCES) -Idv/bch_model $(BCH_DPI),tb_bch_top,$(2)) \
  +test=$(1) +seed=$(2) $(BCH_SIM_PLUSARGS_$(1)))
$(foreach run,$(BCH_SIM_RUNS),$(eval $(call bch_sim_run,$(word 1,$(subst :, ,$(run))),$(word \
  2,$(subst :, ,$(run))))))

# The cover points that every run prints count in make coverage, as those of the other top-level
# testbenches do. coverage.mk is read after this file and sets COVERAGE_LOGS with =, so the logs
# are appended for that target alone.
BCH_COVER_LOGS = $(foreach run,$(BCH_RUNS),$(BUILD)/bch_top/$(subst :,-,$(run)).log) \
  $(foreach run,$(BCH_SIM_RUNS),$(BUILD)/bch_top/sim-$(subst :,-,$(run)).log)
coverage: COVERAGE_LOGS += $(BCH_COVER_LOGS)
