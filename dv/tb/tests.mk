# Top-level testbench: one Verilator build serves every test, and some tests also run in the
# simulator. TB_COVERAGE=1 builds with line and user coverage into its own folder.

TB_DIR := $(BUILD)/tb
TB_COVERAGE ?= 0
TB_VERILATOR_DIR := $(TB_DIR)/verilator$(if $(filter 1,$(TB_COVERAGE)),-coverage)
TB_BINARY := $(TB_VERILATOR_DIR)/Vtb_top
TB_TIMEOUT := 900

# Testbench and the model library without its command-line harness
TB_SV := dv/tb/tb_fec_if.sv dv/tb/tb_pkg.sv dv/tb/tb_top.sv dv/tb/tb_record_cover.sv
TB_MODEL := $(filter-out dv/model/hv_harness.cpp,$(sort $(wildcard dv/model/*.cpp)))
TB_DPI := dv/tb/tb_model_dpi.cpp $(TB_MODEL)
TB_SOURCES := $(MACRO_MODELS) -f $(full.files) -f $(CHECK_LIST) +incdir+dv/tb $(TB_SV)
TB_DEPENDS := $(TB_SV) $(wildcard dv/tb/*.svh) $(TB_DPI) dv/model/hv_model.h \
  $(wildcard rtl/*.sv rtl/*/*.sv rtl/*.f rtl/*/*.f rtl/prim/macro/*.sv)
TB_BUILD_FLAGS := -CFLAGS -O1 $(if $(filter 1,$(TB_COVERAGE)),--coverage-line --coverage-user)

# Full-build profile tables, as the manifest lists them
TB_PROFILE_DIR := dv/tests/cases/profiles
TB_PROFILES := $(TB_DIR)/profiles.txt

# Test and seed of every Verilator run, and of the runs in the simulator with their sizes
TB_RUNS := registers:1 loopback:2 random:3 errors:4 commit:5 reset:6 corner:7 latency:8 \
  latency_gaps:10 throughput:9 back_to_back:11
TB_SIM_RUNS := registers:21 loopback:22 reset:23
TB_SIM_ARGS_loopback := +frames=4
TB_SIM_ARGS_reset := +frames=1

$(TB_BINARY): $(TB_DEPENDS)
	@mkdir -p $(TB_VERILATOR_DIR)
	$(call verilator_binary,$(TB_SOURCES) $(TB_BUILD_FLAGS) $(TB_DPI),tb_top,$(TB_VERILATOR_DIR)) \
	  > $(TB_VERILATOR_DIR)/build.log 2>&1 || { tail -n 40 $(TB_VERILATOR_DIR)/build.log; exit 1; }

$(TB_PROFILES): $(TB_PROFILE_DIR)/manifest.tsv $(wildcard $(TB_PROFILE_DIR)/*.hex)
	@mkdir -p $(TB_DIR)
	awk -F'\t' -v dir=$(TB_PROFILE_DIR) '$$2 == "full" { print dir "/" $$1 ".hex" }' $< > $@
	@test -s $@ || { echo "no full-build profile in $<"; rm -f $@; exit 1; }

# $(call tb_verilator_test,TEST,SEED)
define tb_verilator_test
TESTS += tb_$(1)
.PHONY: test-tb_$(1)
test-tb_$(1): $(TB_BINARY) $(TB_PROFILES)
	$$(call expect_pass,timeout $(TB_TIMEOUT) $$(call verilator_run,$(TB_VERILATOR_DIR),tb_top,$(2)) \
	  +test=$(1) +seed=$(2) +profiles=$(TB_PROFILES) \
	  $(if $(filter 1,$(TB_COVERAGE)),+verilator+coverage+file+$(TB_DIR)/coverage-$(1).dat),$(TB_DIR)/$(1)-$(2).log)
	@echo PASS
endef

# $(call tb_sim_test,TEST,SEED)
define tb_sim_test
TESTS += tb_sim_$(1)
.PHONY: test-tb_sim_$(1)
test-tb_sim_$(1): $(TB_PROFILES)
	$$(call expect_pass,timeout $(TB_TIMEOUT) $$(call sim_run,$(TB_SOURCES) $(TB_DPI),tb_top,$(2)) \
	  +test=$(1) +seed=$(2) +profiles=$(TB_PROFILES) $(TB_SIM_ARGS_$(1)),$(TB_DIR)/sim-$(1)-$(2).log)
	@echo PASS
endef

$(foreach run,$(TB_RUNS),$(eval $(call tb_verilator_test,$(word 1,$(subst :, ,$(run))),$(word 2,$(subst :, ,$(run))))))
$(foreach run,$(TB_SIM_RUNS),$(eval $(call tb_sim_test,$(word 1,$(subst :, ,$(run))),$(word 2,$(subst :, ,$(run))))))
