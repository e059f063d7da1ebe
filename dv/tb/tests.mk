# Top-level testbench: one Verilator model per shipped build serves every test of that build, and
# some tests of the full build also run in the simulator

TB_DIR := $(BUILD)/tb
TB_TIMEOUT := 900

# Testbench and the model library without its command-line harness
TB_SV := dv/tb/tb_fec_if.sv dv/tb/tb_gate_watch.sv dv/tb/tb_pkg.sv dv/tb/tb_top.sv dv/tb/tb_record_cover.sv \
  dv/tb/tb_ecc_cover.sv dv/tb/tb_ecc_take.sv
TB_DPI := dv/tb/tb_model_dpi.cpp $(TB_MODEL)
# Every checker of the build, as its lint reads them
tb_sources = $(MACRO_MODELS) $(tb.$(1).defines) -f $($(1).files) -f $($(1).checks) +incdir+dv/tb $(TB_SV)

# Shipped builds: defines, testbench parameters, profile column of the manifest and test prefix
TB_BUILDS := full layout options_off
tb.full.prefix := tb_
tb.full.profiles := full
tb.layout.defines := +define+HV_LAYOUT
tb.layout.prefix := tb_layout_
tb.layout.profiles := layout
# The options-off build runs at the layout size, which is cheaper
tb.options_off.defines := +define+HV_LAYOUT
tb.options_off.params := $(addprefix -G,$(options_off.params))
tb.options_off.prefix := tb_options_off_
tb.options_off.profiles := layout

# Test and seed of every Verilator run per build, and of the runs in the simulator with their sizes
TB_RUNS := registers:1 loopback:2 random:3 errors:4 commit:5 reset:6 corner:7 latency:8 \
  latency_gaps:10 throughput:9 back_to_back:11 soft_backpressure:12 soft_delay:13 soft_hold:14 \
  soft_reset:15 ecc_single:16 ecc_double:17 gate_noiseless:18 gate_places:19 gate_switching:20
TB_RUNS_full = $(TB_RUNS)
TB_RUNS_layout := registers:31 loopback:32 random:33 errors:34 commit:35 reset:36 corner:37 latency:38 \
  latency_gaps:40 throughput:39 soft_backpressure:52 soft_delay:53 soft_hold:54 soft_reset:55 \
  ecc_single:56 ecc_double:57 gate_random:58 gate_noiseless:59 gate_places:60 gate_together:61 \
  gate_long:62 gate_invalid:63 gate_reset:64 gate_ecc:65 gate_switching:66
TB_RUNS_options_off := registers:41 random:43 errors:44 reset:46 soft_hold:47 ecc_single:48 \
  gate_random:49
TB_SIM_RUNS := registers:21 loopback:22 reset:23
# The switching test has the watch module of every stage count its datapath switching
TB_ARGS_gate_switching := +switching
TB_SIM_ARGS_loopback := +frames=4
TB_SIM_ARGS_reset := +frames=1

# Twelve stages: the stage is verilated once as a hierarchical block, and loops stay loops. The
# build runs in steps because the generated makefile verilates a block twice in parallel when it
# does both under -j. The verilation of the full build takes as much memory as a lint, so it waits
# for one of the lint's memory slots. The design's lint waivers hold here too.
TB_VERILATOR_FLAGS := --cc --exe $(filter-out $(VERILATOR_COVERAGE),$(VERILATOR_FLAGS)) \
  $(LINT_WAIVERS) $(VERILATOR_HIER_FLAGS) --unroll-count 4 $(call hier_main,tb_top)
# Only the layout-size models count coverage. It doubles the full-size build, and the full-size runs
# hit the same lines and branches as the layout-size runs. They count lines and branches
# only, because the testbench counts the test plan's cover points itself, and the cover statements
# of the formal checkers are reached by the proofs' cover runs rather than in simulation.
TB_COVERAGE_BUILDS := layout options_off
tb_coverage = $(if $(filter $(1),$(TB_COVERAGE_BUILDS)),--coverage-line)
# Code that runs once is compiled without optimization: at -O1 the function that registers the
# stage's coverage points alone took the C++ compiler 18 minutes
TB_OPT := OPT_SLOW=-O0 OPT_FAST=-O1
TB_PROFILE_DIR := dv/tests/cases/profiles

# $(call tb_build,BUILD)
define tb_build
$(TB_DIR)/$(1)/Vtb_top: $(TEST_DEPENDS) dv/tb/tests.mk
	@mkdir -p $(TB_DIR)/$(1)
	@echo "verilating tb_top of the $(1) build"
	@{ $(HEAVY) $(VERILATOR) $(TB_VERILATOR_FLAGS) $(call tb_coverage,$(1)) -j $(JOBS) \
	    --Mdir $(TB_DIR)/$(1) --top-module tb_top $(tb.$(1).params) dv/tb/tb_top.vlt \
	    $(call tb_sources,$(1)) $(TB_DPI) && \
	  $(HEAVY) $$(MAKE) --no-print-directory -C $(TB_DIR)/$(1) -f Vtb_top_hier.mk hier_verilation && \
	  $$(MAKE) --no-print-directory -C $(TB_DIR)/$(1) -f Vtb_top_hier.mk hier_build $(TB_OPT); } \
	  > $(TB_DIR)/$(1)-build.log 2>&1 || { tail -n 40 $(TB_DIR)/$(1)-build.log; exit 1; }

$(TB_DIR)/profiles-$(1).txt: $(TB_PROFILE_DIR)/manifest.tsv $(wildcard $(TB_PROFILE_DIR)/*.hex)
	@mkdir -p $(TB_DIR)
	awk -F'\t' -v dir=$(TB_PROFILE_DIR) '$$$$2 == "$(tb.$(1).profiles)" { print dir "/" $$$$1 ".hex" }' $$< > $$@
	@test -s $$@ || { echo "no $(tb.$(1).profiles) profile in $$<"; rm -f $$@; exit 1; }
endef

# $(call tb_verilator_test,BUILD,TEST,SEED)
define tb_verilator_test
TESTS += $(tb.$(1).prefix)$(2)
TB_NO_COVERAGE += $(if $(call tb_coverage,$(1)),,$(tb.$(1).prefix)$(2))
.PHONY: test-$(tb.$(1).prefix)$(2)
$(call test_status,$(tb.$(1).prefix)$(2)): $(TB_DIR)/$(1)/Vtb_top $(TB_DIR)/profiles-$(1).txt
$(call test_run,$(tb.$(1).prefix)$(2),$(3),$(TB_DIR)/$(1)/Vtb_top $(TB_DIR)/profiles-$(1).txt,timeout \
  $(TB_TIMEOUT) $(call verilator_run,$(TB_DIR)/$(1),tb_top,$(3),$(call \
  coverage_file,$(tb.$(1).prefix)$(2),$(3))) +test=$(2) +seed=$(3) +profiles=$(TB_DIR)/profiles-$(1).txt \
  $(TB_ARGS_$(2)))
endef

# $(call tb_sim_test,TEST,SEED)
define tb_sim_test
TESTS += tb_sim_$(1)
.PHONY: test-tb_sim_$(1)
$(call test_status,tb_sim_$(1)): $(TB_DIR)/profiles-full.txt
$(call test_run,tb_sim_$(1),$(2),$(TB_DIR)/profiles-full.txt,timeout $(TB_TIMEOUT) $(call \
  sim_run,$(call tb_sources,full) $(TB_DPI),tb_top,$(2)) +test=$(1) +seed=$(2) \
  +profiles=$(TB_DIR)/profiles-full.txt $(TB_SIM_ARGS_$(1)))
endef

run_test = $(word 1,$(subst :, ,$(1)))
run_seed = $(word 2,$(subst :, ,$(1)))
$(foreach build,$(TB_BUILDS),$(eval $(call tb_build,$(build))) \
  $(foreach run,$(TB_RUNS_$(build)), \
    $(eval $(call tb_verilator_test,$(build),$(call run_test,$(run)),$(call run_seed,$(run))))))
$(foreach run,$(TB_SIM_RUNS),$(eval $(call tb_sim_test,$(call run_test,$(run)),$(call run_seed,$(run)))))
