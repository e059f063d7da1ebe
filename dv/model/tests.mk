# Reference model self-tests and the accuracy comparison

MODEL_BUILD := $(or $(BUILD),build)/model
MODEL_HARNESS := $(MODEL_BUILD)/hv_harness
MODEL_SOURCES := $(wildcard dv/model/*.cpp dv/model/selftest/*.cpp)
MODEL_HEADERS := $(wildcard dv/model/*.h dv/model/selftest/*.h)
MODEL_CXX ?= g++
MODEL_CXXFLAGS := -std=c++17 -O2 -Wall -Wextra -pthread

TESTS += model

$(MODEL_HARNESS): $(MODEL_SOURCES) $(MODEL_HEADERS)
	@mkdir -p $(MODEL_BUILD)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) -o $@ $(MODEL_SOURCES)

.PHONY: test-model model-accuracy gating-figures

test-model: $(MODEL_HARNESS)
	$(MODEL_HARNESS) selftest --cases dv/tests/cases

# Needs Python 3 with NumPy, takes a few minutes on two cores and is not part of the test suite
model-accuracy: $(MODEL_HARNESS)
	python3 dv/bp/model_accuracy.py --harness $(MODEL_HARNESS)

# Needs Python 3 with NumPy, takes about ten minutes on three cores and is not part of the test suite
gating-figures: $(MODEL_HARNESS)
	python3 dv/bp/gating_figures.py --harness $(MODEL_HARNESS) --report $(MODEL_BUILD)/gating_figures.rst
