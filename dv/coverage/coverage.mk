# Line and branch coverage of the shipped RTL, and the test plan's cover points, from the data that
# every Verilator test run writes into build/coverage. Run make test first.
COVERAGE_DATA := $(BUILD)/coverage
COVERAGE_OUTPUT := $(BUILD)/coverage-report
COVERAGE_EXCLUSIONS := dv/coverage/exclusions.txt
COVERAGE_NO_POINTS := dv/coverage/no_points.txt
COVERAGE_TARGET := 90
CI_TARGETS += coverage
COVERAGE_MERGE ?= verilator_coverage
REQUIRED_TOOLS += $(COVERAGE_MERGE)

# Shipped RTL: everything under rtl/ but the checkers and the macro simulation models
COVERAGE_RTL := $(filter-out rtl/check/% rtl/prim/macro/%,$(sort $(shell find rtl -name '*.sv')))

# Tests that write no Verilator data: the C++ model, the profile builder, the simulator runs and the
# top-level runs of the full-size model (TB_COVERAGE_BUILDS)
COVERAGE_NO_DATA = model profiles tb_sim_% bch_model chain $(TB_NO_COVERAGE)

# The top-level runs count the test plan's cover points themselves and print them in their logs.
# The record-queue point and the ECC points of the bound modules are printed only when a stage
# reaches them, and the full-size runs alone reach the window words of 32 and 48 bits. The stage
# test's single-flip runs print the same ECC points and place injections on a frame's last slot
# too, and their logs are read as well. Because the report sums a point over every log, the
# layout build's ecc_single run prints a point of its own for each of its last-slot cases once it
# has checked that the frame's last slot took the injection.
COVERAGE_LOGS = $(foreach build,$(TB_BUILDS),$(foreach run,$(TB_RUNS_$(build)), \
  $(BUILD)/$(tb.$(build).prefix)$(call run_test,$(run))/$(call run_seed,$(run)).log)) \
  $(BUILD)/stage/verilator-ecc-single.log $(BUILD)/stage/verilator-layout-ecc-single.log
COVERAGE_EXPECTED := most_records_held \
  ecc_corrected_window16 ecc_corrected_window32 ecc_corrected_window48 ecc_corrected_record \
  ecc_corrected_control ecc_uncorrectable_window16 ecc_uncorrectable_window32 \
  ecc_uncorrectable_window48 ecc_uncorrectable_record ecc_uncorrectable_control \
  ecc_inject_stalled ecc_inject_last_slot ecc_inject_last_slot_top_control \
  ecc_inject_last_slot_top_record ecc_inject_last_slot_top_window gate_stage_settled \
  gate_stage_skipped gate_mark_on_arrival gate_mark_advance_before_start \
  gate_mark_advance_after_start
COVERAGE_TESTS = $(sort $(filter-out $(COVERAGE_NO_DATA),$(TESTS)))

.PHONY: coverage
coverage:
	python3 dv/coverage/coverage_report.py --data $(COVERAGE_DATA) --output $(COVERAGE_OUTPUT) \
	  --tests "$(COVERAGE_TESTS)" --rtl "$(COVERAGE_RTL)" --exclusions $(COVERAGE_EXCLUSIONS) \
	  --no-points $(COVERAGE_NO_POINTS) \
	  --target $(COVERAGE_TARGET) --merge $(COVERAGE_MERGE) --cover-logs "$(COVERAGE_LOGS)" \
	  --cover-expected "$(COVERAGE_EXPECTED)"
