# Line and branch coverage of the shipped RTL, and the test plan's cover points, from the data that
# every Verilator test run writes into build/coverage. Run make test first.
COVERAGE_DATA := $(BUILD)/coverage
COVERAGE_OUTPUT := $(BUILD)/coverage-report
COVERAGE_EXCLUSIONS := dv/coverage/exclusions.txt
COVERAGE_TARGET := 90
VERILATOR_COVERAGE ?= verilator_coverage
REQUIRED_TOOLS += $(VERILATOR_COVERAGE)

# Shipped RTL: everything under rtl/ but the checkers and the macro simulation models
COVERAGE_RTL := $(filter-out rtl/check/% rtl/prim/macro/%,$(sort $(shell find rtl -name '*.sv')))

# Tests that run no Verilator model: the C++ model, the profile builder and the simulator runs
COVERAGE_NO_DATA := model profiles tb_sim_%
COVERAGE_TESTS = $(sort $(filter-out $(COVERAGE_NO_DATA),$(TESTS)))

.PHONY: coverage
coverage:
	python3 dv/coverage/coverage_report.py --data $(COVERAGE_DATA) --output $(COVERAGE_OUTPUT) \
	  --tests "$(COVERAGE_TESTS)" --rtl "$(COVERAGE_RTL)" --exclusions $(COVERAGE_EXCLUSIONS) \
	  --target $(COVERAGE_TARGET) --merge $(VERILATOR_COVERAGE)
