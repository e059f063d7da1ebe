# Decoder stage and stage chain against the reference model, in Verilator and the simulator

TESTS += stage

STAGE_DIR := $(BUILD)/stage
STAGE_SEEDS := 1 2
STAGE_LAYOUT_SEEDS := 4
STAGE_SIM_SEEDS := 3
# Window memory ECC runs as mode:seed, each with its own plan of injections
STAGE_ECC_RUNS := single:5 double:6 silent:7
STAGE_LAYOUT_ECC_RUNS := single:8 double:9
STAGE_SIM_ECC_RUNS := double:10
# Stage gating: directed mark cases on the single stage, and settled frames skipped along the chain
STAGE_GATE_SEED := 11
STAGE_LAYOUT_GATE_SEED := 12
STAGE_SIM_GATE_SEED := 13
stage_mode = $(word 1,$(subst :, ,$(1)))
stage_seed = $(word 2,$(subst :, ,$(1)))

# The model library without its command-line harness
STAGE_MODEL := $(filter-out dv/model/hv_harness.cpp,$(sort $(wildcard dv/model/*.cpp)))
STAGE_DPI := dv/stage/tb_stage_dpi.cpp $(STAGE_MODEL)
STAGE_PROFILES := $(sort $(wildcard dv/tests/cases/profiles/*.hex dv/tests/cases/model/*.hex))
STAGE_RUN_ARGS := +profiles=$(STAGE_DIR)/profiles.txt

# The design's file list of each size with the checkers of the primitives and of the stage, the
# window's formal twin, the ECC cover points, and the testbench
STAGE_CHECKERS := rtl/check/hv_cn_array_checker.sv rtl/check/hv_window_mem_checker.sv \
  rtl/check/hv_record_queue_checker.sv rtl/check/hv_stage_checker.sv rtl/check/hv_stage_ecc_checker.sv \
  rtl/check/hv_stage_binds.sv rtl/check/hv_window_mem_formal_checker.sv \
  rtl/check/hv_window_mem_formal_binds.sv
STAGE_SOURCES = $(MACRO_MODELS) -f $($(1).files) -f $(CHECK_LIST) $(STAGE_CHECKERS) dv/tb/tb_ecc_cover.sv \
  -f dv/stage/tb_stage.f

# Fourteen stages, one of them without ECC: each kind is verilated once as a hierarchical block,
# and loops stay loops. The build runs in two steps because the generated makefile verilates a
# block twice in parallel when it does both under -j. The design's lint waivers hold here too.
STAGE_VERILATOR_FLAGS := --cc --exe $(filter-out $(VERILATOR_COVERAGE),$(VERILATOR_FLAGS)) \
  $(LINT_WAIVERS) $(VERILATOR_HIER_FLAGS) --unroll-count 4 -CFLAGS -I$(CURDIR)/dv/model \
  $(call hier_main,tb_stage)
STAGE_OPT := OPT_SLOW=-O0 OPT_FAST=-O1

# Only the layout-size model counts coverage. At full size it took a third of the build and a
# quarter to a half of each run, and the full-size runs hit no line or branch of the shipped RTL
# that the layout-size runs miss.
stage.full.directory := $(STAGE_DIR)/verilator
stage.layout.directory := $(STAGE_DIR)/verilator-layout
stage.layout.coverage := $(VERILATOR_COVERAGE)

# $(call stage_verilate,SIZE)
define stage_verilate
$(stage.$(1).directory)/Vtb_stage: $(TEST_DEPENDS) dv/stage/tests.mk
	@mkdir -p $$(@D)
	@echo "verilating tb_stage in $$(@D)"
	@{ $(HEAVY) $(VERILATOR) $(STAGE_VERILATOR_FLAGS) $(stage.$(1).coverage) -j $(JOBS) --Mdir $$(@D) \
	    --top-module tb_stage \
	    dv/stage/tb_stage.vlt $(call STAGE_SOURCES,$(1)) $(STAGE_DPI) && \
	  $(HEAVY) $$(MAKE) --no-print-directory -C $$(@D) -f Vtb_stage_hier.mk hier_verilation && \
	  $$(MAKE) --no-print-directory -C $$(@D) -f Vtb_stage_hier.mk hier_build $(STAGE_OPT); } \
	  > $$(@D)-build.log 2>&1 || { tail -n 40 $$(@D)-build.log; exit 1; }
endef

# The simulator takes the model as a shared library
STAGE_CXX ?= c++
STAGE_DPI_LIBRARY := $(STAGE_DIR)/sim/tb_stage_dpi
STAGE_SVDPI = $(shell $(VERILATOR) --getenv VERILATOR_ROOT)/include/vltstd

$(STAGE_DPI_LIBRARY).so: $(STAGE_DPI) $(wildcard dv/model/*.h)
	@mkdir -p $(@D)
	$(STAGE_CXX) -std=c++17 -O1 -shared -fPIC -Idv/model -I$(STAGE_SVDPI) -o $@ $(STAGE_DPI)

$(STAGE_DIR)/profiles.txt: $(STAGE_PROFILES)
	@mkdir -p $(@D)
	@printf '%s\n' $(STAGE_PROFILES) > $@

.PHONY: test-stage
$(foreach size,full layout,$(eval $(call stage_verilate,$(size))))
$(foreach seed,$(STAGE_SEEDS), \
  $(eval $(call verilator_test,stage,verilator-$(seed),$(stage.full.directory),tb_stage,$(seed), \
    +seed=$(seed) $(STAGE_RUN_ARGS))) \
  $(eval run-stage-verilator-$(seed): $(STAGE_DIR)/profiles.txt))
$(foreach seed,$(STAGE_LAYOUT_SEEDS), \
  $(eval $(call verilator_test,stage,verilator-layout-$(seed),$(stage.layout.directory),tb_stage,$(seed), \
    +seed=$(seed) $(STAGE_RUN_ARGS))) \
  $(eval run-stage-verilator-layout-$(seed): $(STAGE_DIR)/profiles.txt))
$(foreach seed,$(STAGE_SIM_SEEDS), \
  $(eval $(call test_run,stage,sim-$(seed),$(STAGE_DIR)/profiles.txt $(STAGE_DPI_LIBRARY).so, \
    $(call sim_run,$(call STAGE_SOURCES,full) -sv_lib $(STAGE_DPI_LIBRARY) +seed=$(seed) +short \
    $(STAGE_RUN_ARGS),tb_stage,$(seed)))))
# $(call stage_ecc_args,RUN): plusargs of an ECC run
stage_ecc_args = +seed=$(call stage_seed,$(1)) +ecc=$(call stage_mode,$(1)) $(STAGE_RUN_ARGS)
$(foreach run,$(STAGE_ECC_RUNS), \
  $(eval $(call verilator_test,stage,verilator-ecc-$(call stage_mode,$(run)),$(stage.full.directory),tb_stage,$(call stage_seed,$(run)),$(call stage_ecc_args,$(run)))) \
  $(eval run-stage-verilator-ecc-$(call stage_mode,$(run)): $(STAGE_DIR)/profiles.txt))
$(foreach run,$(STAGE_LAYOUT_ECC_RUNS), \
  $(eval $(call verilator_test,stage,verilator-layout-ecc-$(call stage_mode,$(run)),$(stage.layout.directory),tb_stage,$(call stage_seed,$(run)),$(call stage_ecc_args,$(run)))) \
  $(eval run-stage-verilator-layout-ecc-$(call stage_mode,$(run)): $(STAGE_DIR)/profiles.txt))
$(foreach run,$(STAGE_SIM_ECC_RUNS), \
  $(eval $(call test_run,stage,sim-ecc-$(call stage_mode,$(run)),$(STAGE_DIR)/profiles.txt $(STAGE_DPI_LIBRARY).so, \
    $(call sim_run,$(call STAGE_SOURCES,full) -sv_lib $(STAGE_DPI_LIBRARY) $(call stage_ecc_args,$(run)),tb_stage,$(call stage_seed,$(run))))))
$(eval $(call verilator_test,stage,verilator-gate,$(stage.full.directory),tb_stage,$(STAGE_GATE_SEED), \
  +seed=$(STAGE_GATE_SEED) +gate $(STAGE_RUN_ARGS)))
run-stage-verilator-gate: $(STAGE_DIR)/profiles.txt
$(eval $(call verilator_test,stage,verilator-layout-gate,$(stage.layout.directory),tb_stage,$(STAGE_LAYOUT_GATE_SEED), \
  +seed=$(STAGE_LAYOUT_GATE_SEED) +gate $(STAGE_RUN_ARGS)))
run-stage-verilator-layout-gate: $(STAGE_DIR)/profiles.txt
$(eval $(call test_run,stage,sim-gate,$(STAGE_DIR)/profiles.txt $(STAGE_DPI_LIBRARY).so, \
  $(call sim_run,$(call STAGE_SOURCES,full) -sv_lib $(STAGE_DPI_LIBRARY) +seed=$(STAGE_SIM_GATE_SEED) +short \
  +gate $(STAGE_RUN_ARGS),tb_stage,$(STAGE_SIM_GATE_SEED))))
