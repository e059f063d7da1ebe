# Self-test of the primitives, in Verilator and in the simulator

TESTS += prim_fifo

PRIM_FIFO_SOURCES := $(MACRO_MODELS) -f $(PRIM_LIST) -f $(CHECK_LIST) -f dv/prim/tb_prim_fifo.f
PRIM_FIFO_SEEDS := 1 2 3
PRIM_FIFO_DIR := $(BUILD)/prim_fifo

.PHONY: test-prim_fifo
test-prim_fifo:
	@mkdir -p $(PRIM_FIFO_DIR)
	$(call verilator_binary,$(PRIM_FIFO_SOURCES),tb_prim_fifo,$(PRIM_FIFO_DIR)/verilator) \
	  > $(PRIM_FIFO_DIR)/verilator-build.log 2>&1 || { cat $(PRIM_FIFO_DIR)/verilator-build.log; exit 1; }
	for seed in $(PRIM_FIFO_SEEDS); do \
	  $(call expect_pass,$(call verilator_run,$(PRIM_FIFO_DIR)/verilator,tb_prim_fifo,$$seed),$(PRIM_FIFO_DIR)/verilator-$$seed.log); \
	  $(call expect_pass,$(call sim_run,$(PRIM_FIFO_SOURCES),tb_prim_fifo,$$seed),$(PRIM_FIFO_DIR)/sim-$$seed.log); \
	done
	@echo PASS
