# Decoder stage and stage chain against the reference model, in Verilator and the simulator

TESTS += stage

STAGE_DIR := $(BUILD)/stage
STAGE_SEEDS := 1 2
STAGE_LAYOUT_SEEDS := 4
STAGE_SIM_SEEDS := 3

# The model library without its command-line harness
STAGE_MODEL := $(filter-out dv/model/hv_harness.cpp,$(sort $(wildcard dv/model/*.cpp)))
STAGE_DPI := dv/stage/tb_stage_dpi.cpp $(STAGE_MODEL)
STAGE_PROFILES := $(sort $(wildcard dv/tests/cases/profiles/*.hex dv/tests/cases/model/*.hex))
STAGE_RUN_ARGS := +profiles=$(STAGE_DIR)/profiles.txt

# The design's file list of each size with every checker, and the testbench
STAGE_SOURCES = $(MACRO_MODELS) -f $($(1).files) -f $(CHECK_LIST) -f dv/stage/tb_stage.f

# Thirteen stages: each is verilated once as a hierarchical block, and loops stay loops. The
# build runs in two steps because the generated makefile verilates a block twice in parallel
# when it does both under -j.
STAGE_VERILATOR_FLAGS := --cc --main --exe --timing --assert -O1 --x-assign unique --x-initial unique \
  --hierarchical --unroll-count 4 -CFLAGS -I$(CURDIR)/dv/model
STAGE_OPT := OPT_SLOW=-O0 OPT_FAST=-O1

# $(call stage_verilate,DIRECTORY,SIZE)
define stage_verilate
{ $(VERILATOR) $(STAGE_VERILATOR_FLAGS) -j $(JOBS) --Mdir $(1) --top-module tb_stage \
    dv/stage/tb_stage.vlt $(call STAGE_SOURCES,$(2)) $(STAGE_DPI) && \
  $(MAKE) -j $(JOBS) -C $(1) -f Vtb_stage_hier.mk hier_build $(STAGE_OPT); } \
  > $(1)-build.log 2>&1 || { tail -n 40 $(1)-build.log; exit 1; }
endef

# The simulator takes the model as a shared library
STAGE_CXX ?= c++
STAGE_DPI_LIBRARY := $(STAGE_DIR)/sim/tb_stage_dpi
STAGE_SVDPI = $(shell $(VERILATOR) --getenv VERILATOR_ROOT)/include/vltstd

$(STAGE_DPI_LIBRARY).so: $(STAGE_DPI) $(wildcard dv/model/*.h)
	@mkdir -p $(@D)
	$(STAGE_CXX) -std=c++17 -O1 -shared -fPIC -Idv/model -I$(STAGE_SVDPI) -o $@ $(STAGE_DPI)

.PHONY: test-stage
test-stage: $(STAGE_DPI_LIBRARY).so
	@mkdir -p $(STAGE_DIR)
	@printf '%s\n' $(STAGE_PROFILES) > $(STAGE_DIR)/profiles.txt
	$(call stage_verilate,$(STAGE_DIR)/verilator,full)
	$(call stage_verilate,$(STAGE_DIR)/verilator-layout,layout)
	for seed in $(STAGE_SEEDS); do \
	  $(call expect_pass,$(call verilator_run,$(STAGE_DIR)/verilator,tb_stage,$$seed) +seed=$$seed \
	    $(STAGE_RUN_ARGS),$(STAGE_DIR)/verilator-$$seed.log); \
	done
	for seed in $(STAGE_LAYOUT_SEEDS); do \
	  $(call expect_pass,$(call verilator_run,$(STAGE_DIR)/verilator-layout,tb_stage,$$seed) \
	    +seed=$$seed $(STAGE_RUN_ARGS),$(STAGE_DIR)/verilator-layout-$$seed.log); \
	done
	for seed in $(STAGE_SIM_SEEDS); do \
	  $(call expect_pass,$(call sim_run,$(call STAGE_SOURCES,full) -sv_lib $(STAGE_DPI_LIBRARY) +seed=$$seed \
	    +short $(STAGE_RUN_ARGS),tb_stage,$$seed),$(STAGE_DIR)/sim-$$seed.log); \
	done
	@echo PASS
