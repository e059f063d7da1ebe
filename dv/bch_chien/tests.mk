# Chien search of the BCH decoder against locators built from chosen error positions, in Verilator
# and in the simulator

TESTS += bch_chien

BCH_CHIEN_DIR := $(BUILD)/bch_chien
BCH_CHIEN_SOURCES := -f dv/bch_chien/tb_bch_chien.f
BCH_CHIEN_SEEDS := 1 2 3
BCH_CHIEN_CODEWORDS := 300
BCH_CHIEN_SIM_SEED := 4

.PHONY: test-bch_chien
$(eval $(call verilator_model,$(BCH_CHIEN_DIR)/model,tb_bch_chien,$(BCH_CHIEN_SOURCES)))
$(foreach seed,$(BCH_CHIEN_SEEDS), \
  $(eval $(call verilator_test,bch_chien,verilator-$(seed),$(BCH_CHIEN_DIR)/model,tb_bch_chien,$(seed), \
    +seed=$(seed) +codewords=$(BCH_CHIEN_CODEWORDS))))
$(eval $(call test_run,bch_chien,sim-$(BCH_CHIEN_SIM_SEED),, \
  $(call sim_run,$(BCH_CHIEN_SOURCES),tb_bch_chien,$(BCH_CHIEN_SIM_SEED)) \
  +seed=$(BCH_CHIEN_SIM_SEED) +codewords=$(BCH_CHIEN_CODEWORDS)))
