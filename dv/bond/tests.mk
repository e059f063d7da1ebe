# Bonded block's testbench. The layout-size runs share one Verilator model, and the full-size and
# options-off runs compile and run in the simulator. This file is read before dv/tb/tests.mk, so
# what it takes from there is expanded late.

TB_BOND_DIR := $(BUILD)/tb_bond
TB_BOND_TIMEOUT := 900

# Testbench, the single instance's interface and package among it, and the model library with the
# single instance's calls compiled into the shell's
TB_BOND_SV := dv/tb/tb_fec_if.sv dv/tb/tb_pkg.sv dv/bond/tb_bond_if.sv dv/bond/tb_bond_pkg.sv \
  dv/bond/tb_bond_top.sv
TB_BOND_DPI := dv/bond/tb_bond_dpi.cpp $(TB_MODEL)
tb_bond_sources = $(MACRO_MODELS) $(tb_bond.$(1).defines) $(tb_bond.$(1).params) -f $($(1).files) \
  -f $($(1).checks) +incdir+dv/tb +incdir+dv/bond $(TB_BOND_SV)

# Builds (file lists and checkers from the Makefile): testbench parameters and defines, profile
# column of the manifest, test prefix
TB_BOND_BUILDS := bond bond_layout bond_options_off
tb_bond.bond.prefix := tb_bond_
tb_bond.bond.profiles := full
tb_bond.bond_layout.defines := +define+HV_LAYOUT
tb_bond.bond_layout.prefix := tb_bond_layout_
tb_bond.bond_layout.profiles := layout
tb_bond.bond_options_off.defines := +define+HV_LAYOUT
tb_bond.bond_options_off.params = $(addprefix -G,$(options_off.params))
tb_bond.bond_options_off.prefix := tb_bond_options_off_
tb_bond.bond_options_off.profiles := layout

# Test and seed of every run per build
TB_BOND_RUNS_bond := throughput:201
TB_BOND_RUNS_bond_layout := random:211 skew:212 framing:213 invalid:214 latency:215 \
  flags_full:216
TB_BOND_RUNS_bond_options_off := random:221

# $(call tb_bond_profiles,BUILD)
define tb_bond_profiles
$(TB_BOND_DIR)/profiles-$(1).txt: dv/tests/cases/profiles/manifest.tsv $(wildcard dv/tests/cases/profiles/*.hex)
	@mkdir -p $(TB_BOND_DIR)
	awk -F'\t' -v dir=dv/tests/cases/profiles '$$$$2 == "$(tb_bond.$(1).profiles)" { print dir "/" $$$$1 ".hex" }' $$< > $$@
	@test -s $$@ || { echo "no $(tb_bond.$(1).profiles) profile in $$<"; rm -f $$@; exit 1; }
endef

# Each instance is verilated once as a hierarchical block with its stages as blocks inside it, and
# a tap bound into each hands the decoder advance to the testbench, which sees nothing inside a
# block but its ports. The one-time code is compiled without optimization (TB_OPT), as in the
# single instance's models.
TB_BOND_VERILATOR_BUILDS := bond_layout
TB_BOND_VERILATOR_FLAGS = --cc --exe $(filter-out $(VERILATOR_COVERAGE),$(VERILATOR_FLAGS)) \
  $(LINT_WAIVERS) $(VERILATOR_HIER_FLAGS) --unroll-count 4 --coverage-line $(call hier_main,tb_bond_top)
TB_BOND_VERILATOR_SV := dv/bond/tb_bond_advance_tap.sv

# $(call tb_bond_model,BUILD), built in steps as in dv/tb/tests.mk
define tb_bond_model
$(TB_BOND_DIR)/$(1)/Vtb_bond_top: $(TEST_DEPENDS) dv/bond/tests.mk
	@mkdir -p $(TB_BOND_DIR)/$(1)
	@echo "verilating tb_bond_top of the $(1) build"
	@start=$$$$(date +%s); { $(VERILATOR) $(TB_BOND_VERILATOR_FLAGS) -j $(JOBS) --Mdir $(TB_BOND_DIR)/$(1) \
	    --top-module tb_bond_top dv/bond/tb_bond_top.vlt $(call tb_bond_sources,$(1)) \
	    $(TB_BOND_VERILATOR_SV) $(TB_BOND_DPI) && \
	  $$(MAKE) --no-print-directory -C $(TB_BOND_DIR)/$(1) -f Vtb_bond_top_hier.mk hier_verilation && \
	  $$(MAKE) --no-print-directory -C $(TB_BOND_DIR)/$(1) -f Vtb_bond_top_hier.mk hier_build $$(TB_OPT); } \
	  > $(TB_BOND_DIR)/$(1)-build.log 2>&1 || { tail -n 40 $(TB_BOND_DIR)/$(1)-build.log; exit 1; }; \
	  echo "built   tb_bond_top of the $(1) build ($$$$(($$$$(date +%s) - start)) s)"
endef

# $(call tb_bond_verilator_test,BUILD,TEST,SEED)
define tb_bond_verilator_test
TESTS += $(tb_bond.$(1).prefix)$(2)
.PHONY: test-$(tb_bond.$(1).prefix)$(2)
$(call test_status,$(tb_bond.$(1).prefix)$(2)): $(TB_BOND_DIR)/$(1)/Vtb_bond_top $(TB_BOND_DIR)/profiles-$(1).txt
$(call test_run,$(tb_bond.$(1).prefix)$(2),$(3),$(TB_BOND_DIR)/$(1)/Vtb_bond_top \
  $(TB_BOND_DIR)/profiles-$(1).txt,timeout $(TB_BOND_TIMEOUT) $(call \
  verilator_run,$(TB_BOND_DIR)/$(1),tb_bond_top,$(3),$(call coverage_file,$(tb_bond.$(1).prefix)$(2),$(3))) \
  +test=$(2) +seed=$(3) +profiles=$(TB_BOND_DIR)/profiles-$(1).txt $(TB_BOND_ARGS_$(2)))
endef

# $(call tb_bond_sim_test,BUILD,TEST,SEED). A run of the bonded block takes up to 2 GB in the
# simulator at the layout size and 5.4 GB at full size, so it waits for one of the lint's memory
# slots like a lint or a verilation.
define tb_bond_sim_test
TESTS += $(tb_bond.$(1).prefix)$(2)
TB_NO_COVERAGE += $(tb_bond.$(1).prefix)$(2)
.PHONY: test-$(tb_bond.$(1).prefix)$(2)
$(call test_status,$(tb_bond.$(1).prefix)$(2)): $(TB_BOND_DIR)/profiles-$(1).txt
$(call test_run,$(tb_bond.$(1).prefix)$(2),$(3),$(TB_BOND_DIR)/profiles-$(1).txt,$(HEAVY) timeout \
  $(TB_BOND_TIMEOUT) $(call sim_run,$(call tb_bond_sources,$(1)) $(TB_BOND_DPI),tb_bond_top,$(3)) \
  +test=$(2) +seed=$(3) +profiles=$(TB_BOND_DIR)/profiles-$(1).txt $(TB_BOND_ARGS_$(2)))
endef

# $(call tb_bond_test,BUILD,TEST,SEED)
tb_bond_test = $(call tb_bond_$(if $(filter $(1),$(TB_BOND_VERILATOR_BUILDS)),verilator,sim)_test,$(1),$(2),$(3))

$(foreach build,$(TB_BOND_VERILATOR_BUILDS),$(eval $(call tb_bond_model,$(build))))
$(foreach build,$(TB_BOND_BUILDS),$(eval $(call tb_bond_profiles,$(build))) \
  $(foreach run,$(TB_BOND_RUNS_$(build)), \
    $(eval $(call tb_bond_test,$(build),$(word 1,$(subst :, ,$(run))),$(word 2,$(subst :, ,$(run)))))))

# Register, ECC, lockstep, reset and coded lane stall runs
TB_BOND_REG_RUNS_bond_layout := registers:231 commit:232 lane_errors:233 lockstep:234 \
  lockstep_groups:235 enc_stall:236 reset:237 reset_short:238 lockstep_apb:239 apb_reads:230
TB_BOND_REG_RUNS_bond_options_off := registers:241 reset:242
$(foreach build,bond_layout bond_options_off,$(foreach run,$(TB_BOND_REG_RUNS_$(build)), \
  $(eval $(call tb_bond_test,$(build),$(word 1,$(subst :, ,$(run))),$(word 2,$(subst :, ,$(run)))))))

# The cover points that the bonded block's runs print count in make coverage like those of the
# single instance's runs. coverage.mk is read after this file and sets COVERAGE_LOGS with =, so the
# logs are appended for that target alone.
TB_BOND_COVER_LOGS = $(foreach build,$(TB_BOND_BUILDS), \
  $(foreach run,$(TB_BOND_RUNS_$(build)) $(TB_BOND_REG_RUNS_$(build)), \
    $(BUILD)/$(tb_bond.$(build).prefix)$(word 1,$(subst :, ,$(run)))/$(word 2,$(subst :, ,$(run))).log))
coverage: COVERAGE_LOGS += $(TB_BOND_COVER_LOGS)

# Every run prints each of its points, even at zero, and the owed-pair and full flag FIFO points
# are also expected by name, so that a run that stopped printing them fails as well
TB_BOND_COVER_EXPECTED := status_owed_lane0 status_owed_lane1 error_frames_ahead_lane0 \
  error_frames_ahead_lane1 flag_fifo_full_lane0 flag_fifo_full_lane1
coverage: COVERAGE_EXPECTED += $(TB_BOND_COVER_EXPECTED)
