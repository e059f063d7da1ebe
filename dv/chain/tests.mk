# Chained run: BCH encoder, the FEC's layout build with an AWGN channel, BCH decoder. One run in the
# simulator, which costs less than a hierarchical Verilator build of the layout decoder.

TESTS += chain

CHAIN_SEED := 1
CHAIN_BCH_CHECKS := rtl/check/hv_check_bch.f
CHAIN_SOURCES = $(MACRO_MODELS) -f $(layout.files) -f $(TOP_CHECK_LIST) -f rtl/hv_bch.f \
  -f $(CHAIN_BCH_CHECKS) dv/chain/tb_chain.sv
CHAIN_DPI = -Idv/bch_model dv/chain/tb_chain_dpi.cpp $(TB_MODEL) dv/bch_model/hv_bch_model.cpp

# 100 frames of the 7/8 profile at 4.0 dB carry 104 codewords of W = 30, and leave about half of
# the frames with a few wrong bits
CHAIN_ARGS := +profile=dv/tests/cases/profiles/layout_k24_m30.hex +length=128 +frames=100 +words=30 \
  +ebn0=4.0 +stall=10

.PHONY: test-chain
$(eval $(call test_run,chain,seed-$(CHAIN_SEED),,timeout 900 $(call \
  sim_run,$(CHAIN_SOURCES) $(CHAIN_DPI),tb_chain,$(CHAIN_SEED)) +seed=$(CHAIN_SEED) $(CHAIN_ARGS)))
