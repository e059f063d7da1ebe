# Key-equation unit test against a textbook Berlekamp-Massey, in Verilator and in the simulator

TESTS += bch_keq

BCH_KEQ_DIR := $(BUILD)/bch_keq
BCH_KEQ_CHECKERS := rtl/check/hv_bch_keq_checker.sv rtl/check/hv_bch_keq_binds.sv
BCH_KEQ_SOURCES := -f $(CHECK_LIST) $(MACRO_MODELS) -f $(PRIM_LIST) -f dv/bch_keq/tb_bch_keq.f \
  $(BCH_KEQ_CHECKERS)
BCH_KEQ_SEEDS := 1 2
BCH_KEQ_RECORDS := 800
BCH_KEQ_SIM_RECORDS := 200

.PHONY: test-bch_keq
$(eval $(call verilator_model,$(BCH_KEQ_DIR)/verilator,tb_bch_keq,$(BCH_KEQ_SOURCES)))
$(foreach seed,$(BCH_KEQ_SEEDS), \
  $(eval $(call verilator_test,bch_keq,verilator-$(seed),$(BCH_KEQ_DIR)/verilator,tb_bch_keq,$(seed), \
    +seed=$(seed) +records=$(BCH_KEQ_RECORDS))))
$(eval $(call test_run,bch_keq,sim-3,, \
  $(call sim_run,$(BCH_KEQ_SOURCES),tb_bch_keq,3) +seed=3 +records=$(BCH_KEQ_SIM_RECORDS)))
