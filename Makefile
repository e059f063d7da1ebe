# Lint, design-rule and test entry points of Helvellyn-FEC

SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := all

BUILD := build
JOBS ?= $(shell nproc)

include tools/tools.mk

# Every Verilator model compiles the same run-time library, so its objects go through a compiler
# cache in the build folder and are compiled once per set of flags. The mutants' copies of the tree
# share the cache of the make that started them.
CCACHE := $(shell command -v ccache)
ifneq ($(CCACHE),)
export OBJCACHE := $(CCACHE)
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR := $(CURDIR)
export CCACHE_NOHASHDIR := 1
endif

VERILATOR ?= verilator
SLANG ?= slang
VERIBLE_FORMAT ?= verible-verilog-format
REQUIRED_TOOLS += $(VERILATOR) $(SLANG) $(VERIBLE_FORMAT)

# Sources
MACRO_MODELS := $(sort $(wildcard rtl/prim/macro/*.sv))
PRIM_LIST := rtl/prim/hv_prim.f
CHECK_LIST := rtl/check/hv_check.f
TOP_CHECK_LIST := rtl/check/hv_check_top.f
LINT_WAIVERS := rtl/lint/verilator.vlt
SV_FILES := $(sort $(shell find rtl dv -name '*.sv' -o -name '*.svh'))

# Builds: file list, top module and top parameter overrides
full.files := rtl/hv_fec.f
full.top := hv_fec_top
layout.files := rtl/hv_fec_layout.f
layout.top := hv_fec_top
options_off.files := rtl/hv_fec.f
options_off.top := hv_fec_top
options_off.params := ENCODER_EN=0 STATS_EN=0 SHORTENING_EN=0 SOFT_EN=0 ECC_EN=0
SHIPPED_BUILDS := full layout options_off
$(foreach build,$(SHIPPED_BUILDS),$(eval $(build).checks := $(TOP_CHECK_LIST)))

# The bonded block, two instances behind the shell
BOND_CHECK_LIST := rtl/check/hv_check_bond.f
bond.files := rtl/hv_fec_bond.f
bond.top := hv_fec_bond
bond_layout.files := rtl/hv_fec_bond_layout.f
bond_layout.top := hv_fec_bond
bond_options_off.files := rtl/hv_fec_bond.f
bond_options_off.top := hv_fec_bond
bond_options_off.params := $(options_off.params)
BOND_BUILDS := bond bond_layout bond_options_off
$(foreach build,$(BOND_BUILDS),$(eval $(build).checks := $(BOND_CHECK_LIST)))

# The BCH outer codec
BCH_CHECK_LIST := rtl/check/hv_check_bch.f
bch.files := rtl/hv_bch.f
bch.top := hv_bch_top
bch.checks := $(BCH_CHECK_LIST)
bch.waivers := rtl/lint/bch.vlt
BCH_BUILDS := bch

# Each primitive on its own, at sizes that reach every storage form
prim_fifo.top := hv_fifo
prim_fifo_deep.top := hv_fifo
prim_fifo_deep.params := DEPTH=300 WIDTH=16
prim_fifo_wide.top := hv_fifo
prim_fifo_wide.params := DEPTH=50 WIDTH=100
prim_ram.top := hv_ram_1r1w
prim_ram_window.top := hv_ram_1r1w
prim_ram_window.params := DEPTH=19 WIDTH=768
prim_ram_secded.top := hv_ram_1r1w_secded
prim_ram_secded.params := DEPTH=19 DATA_W=48
prim_skid.top := hv_skid_buf
PRIM_BUILDS := prim_fifo prim_fifo_deep prim_fifo_wide prim_ram prim_ram_window prim_ram_secded prim_skid
$(foreach build,$(PRIM_BUILDS),$(eval $(build).files := $(PRIM_LIST)))
$(foreach build,$(PRIM_BUILDS),$(eval $(build).checks := $(CHECK_LIST)))

BUILDS := $(SHIPPED_BUILDS) $(BOND_BUILDS) $(BCH_BUILDS) $(PRIM_BUILDS)

ALL_BUILDS := $(SHIPPED_BUILDS) $(BOND_BUILDS) $(BCH_BUILDS) $(PRIM_BUILDS)

define build_settings
lint-verilator-$(1) lint-slang-$(1) elab-$(1): TOP := $($(1).top)
lint-verilator-$(1) lint-slang-$(1) elab-$(1): FILELIST := $($(1).files)
lint-verilator-$(1) lint-slang-$(1) elab-$(1): PARAMS := $($(1).params)
lint-verilator-$(1) lint-slang-$(1): CHECKS := $($(1).checks)
endef
$(foreach build,$(ALL_BUILDS),$(eval $(call build_settings,$(build))))

.PHONY: all lint lint-format format elab test clean check-tools
all: lint elab test

# Lint
SLANG_FLAGS := --quiet --error-limit 0 -Wextra -Werror

# Verilator flattens both decoders of a bonded build, 24 stages, which at full size peaks at 17.8 GiB,
# so of the bonded builds only the layout build is linted by Verilator here. The full-size and
# options-off bonded lints run alone, outside CI. slang and the design rules read all three.
VERILATOR_LINT_BUILDS := $(SHIPPED_BUILDS) bond_layout $(BCH_BUILDS) $(PRIM_BUILDS)

# A lint builds no model, so Verilator's optimizations are off, which takes 40% off a build's lint.
# Gate optimization stays on because without it the lint needs more memory. Optimizations only
# remove logic before the scheduler looks for loops, so with them off the lint can only warn more.
# Verilator carries a lint on to C++, which it builds in memory and drops, so loops stay rolled and
# the C++ has no comments. The checks after unrolling (latches, combinational loops, mixed
# assignments) look at whole variables, so a rolled loop gives them the same warnings.
VERILATOR_LINT_OPT := -O0 -fgate --unroll-count 0 --no-decoration

lint: lint-format $(addprefix lint-verilator-,$(VERILATOR_LINT_BUILDS)) $(addprefix lint-slang-,$(BUILDS))

.PHONY: $(addprefix lint-verilator-,$(ALL_BUILDS)) $(addprefix lint-slang-,$(ALL_BUILDS))
# A lint of a shipped or bonded build takes several gigabytes, so at most HEAVY_SLOTS of them run
# at once
HEAVY := dv/heavy.sh
$(addprefix lint-verilator-,$(ALL_BUILDS)): lint-verilator-%:
	$(if $(filter $*,$(SHIPPED_BUILDS) $(BOND_BUILDS)),$(HEAVY)) $(VERILATOR) --lint-only -Wall --quiet $(VERILATOR_LINT_OPT) \
	  --top-module $(TOP) $(addprefix -G,$(PARAMS)) \
	  $(LINT_WAIVERS) $($*.waivers) $(MACRO_MODELS) -f $(FILELIST) -f $(CHECKS)

$(addprefix lint-slang-,$(ALL_BUILDS)): lint-slang-%:
	$(SLANG) $(SLANG_FLAGS) --top $(TOP) $(addprefix -G ,$(PARAMS)) \
	  $(MACRO_MODELS) -f $(FILELIST) -f $(CHECKS)

# Verible takes several files only with --inplace, and changes none of them under --verify
lint-format:
	$(VERIBLE_FORMAT) --verify --inplace $(SV_FILES)

format:
	$(VERIBLE_FORMAT) --inplace $(SV_FILES)

# Design rules
elab: $(addprefix elab-,$(BUILDS))

.PHONY: $(addprefix elab-,$(ALL_BUILDS))
$(addprefix elab-,$(ALL_BUILDS)): elab-%:
	$(call elab_check,$(TOP),$(FILELIST),$(PARAMS),$(MACRO_MODELS),$(BUILD)/elab/$*)

# Simulation helpers for test rules
# Every Verilator model of a test counts line, branch and user coverage, and every run writes its
# own data file, so that the coverage report needs no build of its own.
COVERAGE_DIR := $(BUILD)/coverage
VERILATOR_COVERAGE := --coverage-line --coverage-user
VERILATOR_FLAGS := --assert --timing -O1 --x-assign unique --x-initial unique $(VERILATOR_COVERAGE)

# $(call verilator_binary,SOURCES,TOP,DIRECTORY): assertions on, registers and memories start random.
# The C++ build runs under this make, so that it shares the job slots. A unit test's runs take
# seconds while its build takes minutes, so its C++ is compiled without optimization, which halves
# the build.
UNIT_OPT := OPT_FAST=-O0 OPT_SLOW=-O0
verilator_binary = $(VERILATOR) --cc --exe --main $(VERILATOR_FLAGS) -j $(JOBS) --Mdir $(3) \
  --top-module $(2) $(1) && $(MAKE) --no-print-directory -C $(3) -f V$(2).mk $(UNIT_OPT)
# $(call hier_main,TOP): Verilator options for the main of a model with hierarchical blocks, which
# writes the coverage before the final processes delete the blocks' models
hier_main = dv/coverage/hier_main.cpp -CFLAGS -DHV_MODEL=V$(1)
# Verilator 5.052 links the library of a parameterized hierarchical block into the top model only
# when it is given a hierarchical parameters file, and otherwise verilates the block into the top
# model a second time, a defect of that version. Our blocks have no type parameters, so the file is
# empty.
VERILATOR_HIER_FLAGS := --hierarchical --hierarchical-params-file /dev/null
# $(call verilator_run,DIRECTORY,TOP,SEED[,COVERAGE_FILE])
verilator_run = $(1)/V$(2) +verilator+seed+$(3) +verilator+rand+reset+2 \
  +verilator+coverage+file+$(or $(4),$(1)/coverage-$(3).dat)
# $(call expect_pass,COMMAND,LOG): passes only if COMMAND exits 0 and prints a line PASS
expect_pass = { $(1); } > $(2) 2>&1 && grep -qx PASS $(2) || { tail -n 20 $(2); echo "FAIL: $(2)"; exit 1; }

# The C++ reference model without its command-line harness, which the testbenches call through DPI-C
TB_MODEL := $(filter-out dv/model/hv_harness.cpp,$(sort $(wildcard dv/model/*.cpp)))

# Any source or test input can change a model
TEST_DEPENDS := $(SV_FILES) $(MACRO_MODELS) $(wildcard rtl/*.f rtl/*/*.f rtl/lint/*.vlt dv/*/*.f \
  dv/*/*.vlt dv/*/*.cpp dv/*/*.h)

# $(call verilator_model,DIRECTORY,TOP,SOURCES): a rule for DIRECTORY/VTOP, built once for every run
define verilator_model
$(1)/V$(2): $(TEST_DEPENDS)
	@mkdir -p $(1)
	@start=$$$$(date +%s); { $$(call verilator_binary,$(3),$(2),$(1)); } > $(1)-build.log 2>&1 || \
	  { tail -n 40 $(1)-build.log; echo "FAIL: $(1)-build.log"; exit 1; }; \
	  echo "built   $(1)/V$(2) ($$$$(($$$$(date +%s) - start)) s)"
endef

# $(call test_run,TEST,RUN,PREREQUISITES,COMMAND): one run of a test, logged to BUILD/TEST/RUN.log.
# A Verilator run writes its coverage to $(call coverage_file,TEST,RUN).
coverage_file = $(COVERAGE_DIR)/$(1)-$(2).dat
define test_run
test-$(1): run-$(1)-$(2)
.PHONY: run-$(1)-$(2)
run-$(1)-$(2): $(3)
	@mkdir -p $(BUILD)/$(1) $(COVERAGE_DIR)
	@start=$$$$(date +%s); $$(call expect_pass,$(4),$(BUILD)/$(1)/$(2).log); \
	  echo "passed  $(1) $(2) ($$$$(($$$$(date +%s) - start)) s)"
endef

# $(call verilator_test,TEST,RUN,DIRECTORY,TOP,SEED,PLUSARGS): one run of the model DIRECTORY/VTOP
verilator_test = $(call test_run,$(1),$(2),$(3)/V$(4),$(call verilator_run,$(3),$(4),$(5),$(call \
  coverage_file,$(1),$(2))) $(6))

# Tests: each dv/<area>/tests.mk adds names to TESTS and a rule test-<name> that fails on failure.
# `make test` runs them all at once, each with its log in BUILD/test/<name>.log. A model that
# several tests share is a prerequisite of their logs, so that it is built once, before them.
# A name in dv/known_issues.txt is run and reported but does not fail the suite.
TESTS :=
CI_TARGETS := lint elab test
KNOWN_ISSUES := dv/known_issues.txt
TEST_DIR := $(BUILD)/test
test_status = $(TEST_DIR)/$(1).status
# Tests with the longest builds and runs start first. The full-size bonded run needs no model and is
# the longest single run, so it starts at once rather than ending the suite. The single instance's
# top-level tests follow, whose models take longest to build, then the stage test and the other
# bonded runs.
TEST_FIRST = $(filter tb_bond_throughput,$(TESTS)) $(filter-out tb_bond_%,$(filter tb_%,$(TESTS))) \
  $(filter stage,$(TESTS)) $(filter tb_bond_%,$(TESTS))
test_order = $(TEST_FIRST) $(filter-out $(TEST_FIRST),$(TESTS))
# Runs in parallel when make was called without -j
PARALLEL = $(if $(filter -j%,$(MAKEFLAGS)),,-j $(JOBS))

.PHONY: FORCE
FORCE:

$(TEST_DIR)/%.status: FORCE
	@mkdir -p $(TEST_DIR)
	@if $(MAKE) --no-print-directory test-$* > $(TEST_DIR)/$*.log 2>&1; then \
	  echo passed > $@; else echo failed > $@; fi

test:
	@rm -rf $(TEST_DIR) $(COVERAGE_DIR)
	@mkdir -p $(TEST_DIR) $(COVERAGE_DIR)
	@$(MAKE) --no-print-directory -k $(PARALLEL) $(foreach name,$(test_order),$(call test_status,$(name))) || true
	@passed=0; failed=0; known=0; \
	for name in $(sort $(TESTS)); do \
	  log=$(TEST_DIR)/$$name.log; \
	  if [ "$$(cat $(TEST_DIR)/$$name.status 2> /dev/null)" = passed ]; then \
	    passed=$$((passed + 1)); echo "passed  $$name"; continue; \
	  fi; \
	  [ -f $$log ] || log="not run, a model it needs did not build: see above"; \
	  if awk -v name=$$name '$$1 == name { found = 1 } END { exit !found }' $(KNOWN_ISSUES); then \
	    known=$$((known + 1)); echo "known   $$name (see $$log)"; \
	  else \
	    failed=$$((failed + 1)); echo "FAILED  $$name (see $$log)"; \
	    [ ! -f "$$log" ] || tail -n 20 $$log | sed 's/^/    /'; \
	  fi; \
	done; \
	summary="test: $$passed passed, $$failed failed"; \
	if [ $$known -gt 0 ]; then summary="$$summary, $$known known"; fi; \
	echo "$$summary"; \
	if [ $$((passed + failed + known)) -eq 0 ]; then echo "no test ran"; exit 1; fi; \
	[ $$failed -eq 0 ]

check-tools:
	@for tool in $(REQUIRED_TOOLS); do \
	  command -v $$tool > /dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done

clean:
	rm -rf $(BUILD)

-include $(sort $(wildcard dv/*/tests.mk))
-include syn/syn.mk
-include dv/formal/formal.mk
-include dv/coverage/coverage.mk
-include dv/mutants/mutants.mk

# CI: every piece at once, each logged to BUILD/ci/<piece>.log, then one summary. A makefile joins
# by adding its target to CI_TARGETS, and names in ci.<target>.after the pieces that must end first.
CI_DIR := $(BUILD)/ci
CI_TARGETS += $(if $(wildcard dv/formal/formal.mk),formal)
ci.coverage.after ?= test
ci_status = $(CI_DIR)/$(1).status

ci_pieces = $(call unique,$(CI_TARGETS))
unique = $(if $(1),$(firstword $(1)) $(call unique,$(filter-out $(firstword $(1)),$(1))))
$(foreach target,$(CI_TARGETS),$(foreach after,$(ci.$(target).after), \
  $(eval $(call ci_status,$(target)): $(call ci_status,$(after)))))

$(CI_DIR)/%.status: FORCE
	@mkdir -p $(CI_DIR)
	@start=$$(date +%s); \
	if $(MAKE) --no-print-directory $* > $(CI_DIR)/$*.log 2>&1; then result=passed; else result=FAILED; fi; \
	echo "$$result $$(($$(date +%s) - start))" > $@; \
	echo "$$result  $* ($$(($$(date +%s) - start)) s)"

.PHONY: ci
ci:
	@rm -rf $(CI_DIR)
	@mkdir -p $(CI_DIR)
	@echo "ci: $(ci_pieces) with $(JOBS) jobs"
	@$(MAKE) --no-print-directory -k $(PARALLEL) $(foreach target,$(ci_pieces),$(call ci_status,$(target))) || true
	@passed=0; failed=0; \
	for target in $(ci_pieces); do \
	  read -r result seconds < $(CI_DIR)/$$target.status 2> /dev/null || { result=FAILED; seconds=0; }; \
	  if [ $$result = passed ]; then passed=$$((passed + 1)); else \
	    failed=$$((failed + 1)); echo "FAILED  $$target (see $(CI_DIR)/$$target.log)"; \
	    tail -n 30 $(CI_DIR)/$$target.log 2> /dev/null | sed 's/^/    /'; \
	  fi; \
	done; \
	echo "ci: $$passed passed, $$failed failed"; \
	grep -h '^test: ' $(CI_DIR)/test.log 2> /dev/null || echo "test: no summary in $(CI_DIR)/test.log"; \
	[ $$failed -eq 0 ]
