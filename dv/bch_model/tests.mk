# BCH codec model: self-test, generator package and the comparison with galois

BCH_MODEL_BUILD := $(BUILD)/bch_model
BCH_MODEL_HARNESS := $(BCH_MODEL_BUILD)/hv_bch_harness
BCH_MODEL_SOURCES := dv/bch_model/hv_bch_model.cpp dv/bch_model/hv_bch_harness.cpp
BCH_MODEL_CXX ?= g++
BCH_MODEL_CXXFLAGS := -std=c++17 -O1 -Wall -Wextra -Werror

TESTS += bch_model

$(BCH_MODEL_HARNESS): $(BCH_MODEL_SOURCES) dv/bch_model/hv_bch_model.h
	@mkdir -p $(BCH_MODEL_BUILD)
	$(BCH_MODEL_CXX) $(BCH_MODEL_CXXFLAGS) -o $@ $(BCH_MODEL_SOURCES)

.PHONY: test-bch_model bch-code
$(eval $(call test_run,bch_model,selftest,$(BCH_MODEL_HARNESS),$(BCH_MODEL_HARNESS) selftest))
$(eval $(call test_run,bch_model,galois,$(BCH_MODEL_HARNESS), \
  python3 dv/bch_model/bch_code.py --check --harness $(BCH_MODEL_HARNESS)))

# Rewrites rtl/bch/hv_bch_code_pkg.sv
bch-code:
	python3 dv/bch_model/bch_code.py --write
