# Self-test of the primitives, in Verilator and in the simulator

TESTS += prim_fifo

PRIM_FIFO_SOURCES := $(MACRO_MODELS) -f $(PRIM_LIST) -f $(CHECK_LIST) -f dv/prim/tb_prim_fifo.f
PRIM_FIFO_SEEDS := 1 2 3
PRIM_FIFO_DIR := $(BUILD)/prim_fifo

.PHONY: test-prim_fifo
$(eval $(call verilator_model,$(PRIM_FIFO_DIR)/verilator,tb_prim_fifo,$(PRIM_FIFO_SOURCES)))
$(foreach seed,$(PRIM_FIFO_SEEDS), \
  $(eval $(call verilator_test,prim_fifo,verilator-$(seed),$(PRIM_FIFO_DIR)/verilator,tb_prim_fifo,$(seed),)) \
  $(eval $(call test_run,prim_fifo,sim-$(seed),,$(call sim_run,$(PRIM_FIFO_SOURCES),tb_prim_fifo,$(seed)))))
