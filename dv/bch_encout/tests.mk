# Encoder, decoder output stage and register file of the BCH codec against the testbench's own
# models (bit-serial division, roots of the codewords, output words and latencies, counters), in
# Verilator and in the simulator

TESTS += bch_encout

BCH_ENCOUT_DIR := $(BUILD)/bch_encout
BCH_ENCOUT_CHECKERS := rtl/check/hv_bch_enc_checker.sv rtl/check/hv_bch_dec_out_checker.sv \
  rtl/check/hv_bch_regs_checker.sv rtl/check/hv_bch_encout_binds.sv
BCH_ENCOUT_SOURCES := -f $(CHECK_LIST) $(MACRO_MODELS) -f $(PRIM_LIST) \
  -f dv/bch_encout/tb_bch_encout.f $(BCH_ENCOUT_CHECKERS)
BCH_ENCOUT_SEEDS := 1 2

.PHONY: test-bch_encout
$(eval $(call verilator_model,$(BCH_ENCOUT_DIR)/verilator,tb_bch_encout,$(BCH_ENCOUT_SOURCES)))
$(foreach seed,$(BCH_ENCOUT_SEEDS), \
  $(eval $(call verilator_test,bch_encout,verilator-$(seed),$(BCH_ENCOUT_DIR)/verilator,tb_bch_encout,$(seed), \
    +seed=$(seed))))
$(eval $(call test_run,bch_encout,sim-3,, \
  $(call sim_run,$(BCH_ENCOUT_SOURCES),tb_bch_encout,3) +seed=3))
