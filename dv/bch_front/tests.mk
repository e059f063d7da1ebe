# Unit test of the BCH decoder's syndrome unit and buffer, in Verilator and in the simulator

TESTS += bch_front

BCH_FRONT_DIR := $(BUILD)/bch_front
BCH_FRONT_SOURCES := $(MACRO_MODELS) -f $(PRIM_LIST) -f $(CHECK_LIST) -f dv/bch_front/tb_bch_front.f
BCH_FRONT_SEEDS := 1 2
BCH_FRONT_PACKETS := 80
# The simulator runs fewer packets
BCH_FRONT_SIM_PACKETS := 40
BCH_FRONT_SIM_SEED := 3

.PHONY: test-bch_front
$(eval $(call verilator_model,$(BCH_FRONT_DIR)/verilator,tb_bch_front,$(BCH_FRONT_SOURCES)))
$(foreach seed,$(BCH_FRONT_SEEDS), \
  $(eval $(call verilator_test,bch_front,verilator-$(seed),$(BCH_FRONT_DIR)/verilator,tb_bch_front,$(seed), \
    +seed=$(seed) +packets=$(BCH_FRONT_PACKETS))))
$(eval $(call test_run,bch_front,sim-$(BCH_FRONT_SIM_SEED),, \
  $(call sim_run,$(BCH_FRONT_SOURCES),tb_bch_front,$(BCH_FRONT_SIM_SEED)) \
  +seed=$(BCH_FRONT_SIM_SEED) +packets=$(BCH_FRONT_SIM_PACKETS)))
