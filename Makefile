# Lint, design-rule and test entry points of Helvellyn-FEC

SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := all

BUILD := build
JOBS ?= $(shell nproc)

include tools/tools.mk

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
options_off.params := ENCODER_EN=0 STATS_EN=0 SHORTENING_EN=0
SHIPPED_BUILDS := full layout options_off
$(foreach build,$(SHIPPED_BUILDS),$(eval $(build).checks := $(TOP_CHECK_LIST)))

# Each primitive on its own, at sizes that reach every storage form
prim_fifo.top := hv_fifo
prim_fifo_deep.top := hv_fifo
prim_fifo_deep.params := DEPTH=300 WIDTH=16
prim_fifo_wide.top := hv_fifo
prim_fifo_wide.params := DEPTH=50 WIDTH=100
prim_ram.top := hv_ram_1r1w
prim_ram_window.top := hv_ram_1r1w
prim_ram_window.params := DEPTH=19 WIDTH=768
prim_skid.top := hv_skid_buf
PRIM_BUILDS := prim_fifo prim_fifo_deep prim_fifo_wide prim_ram prim_ram_window prim_skid
$(foreach build,$(PRIM_BUILDS),$(eval $(build).files := $(PRIM_LIST)))
$(foreach build,$(PRIM_BUILDS),$(eval $(build).checks := $(CHECK_LIST)))

BUILDS := $(SHIPPED_BUILDS) $(PRIM_BUILDS)

ALL_BUILDS := $(SHIPPED_BUILDS) $(PRIM_BUILDS)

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

lint: lint-format $(addprefix lint-verilator-,$(BUILDS)) $(addprefix lint-slang-,$(BUILDS))

.PHONY: $(addprefix lint-verilator-,$(ALL_BUILDS)) $(addprefix lint-slang-,$(ALL_BUILDS))
$(addprefix lint-verilator-,$(ALL_BUILDS)): lint-verilator-%:
	$(VERILATOR) --lint-only -Wall --quiet --top-module $(TOP) $(addprefix -G,$(PARAMS)) \
	  $(LINT_WAIVERS) $(MACRO_MODELS) -f $(FILELIST) -f $(CHECKS)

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
# $(call verilator_binary,SOURCES,TOP,DIRECTORY): assertions on, registers and memories start random
verilator_binary = $(VERILATOR) --binary --assert --timing -O1 --x-assign unique --x-initial unique \
  -j $(JOBS) --Mdir $(3) --top-module $(2) $(1)
# $(call verilator_run,DIRECTORY,TOP,SEED)
verilator_run = $(1)/V$(2) +verilator+seed+$(3) +verilator+rand+reset+2
# $(call expect_pass,COMMAND,LOG): passes only if COMMAND exits 0 and prints a line PASS
expect_pass = { $(1); } > $(2) 2>&1 && grep -qx PASS $(2) || { tail -n 20 $(2); echo "FAIL: $(2)"; exit 1; }

# Tests: each dv/<area>/tests.mk adds names to TESTS and a rule test-<name> that fails on failure.
# A name in dv/known_issues.txt is run and reported but does not fail the suite.
TESTS :=
KNOWN_ISSUES := dv/known_issues.txt

test:
	@mkdir -p $(BUILD)/test
	@passed=0; failed=0; known=0; \
	for name in $(sort $(TESTS)); do \
	  log=$(BUILD)/test/$$name.log; \
	  if $(MAKE) --no-print-directory test-$$name > $$log 2>&1; then \
	    passed=$$((passed + 1)); echo "passed  $$name"; \
	  elif awk -v name=$$name '$$1 == name { found = 1 } END { exit !found }' $(KNOWN_ISSUES); then \
	    known=$$((known + 1)); echo "known   $$name (see $$log)"; \
	  else \
	    failed=$$((failed + 1)); echo "FAILED  $$name (see $$log)"; tail -n 20 $$log | sed 's/^/    /'; \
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
-include dv/mutants/mutants.mk
-include dv/coverage/coverage.mk
