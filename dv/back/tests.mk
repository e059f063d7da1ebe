# Unit test of the decoder back end (hv_syndrome and hv_egress) behind a behavioural stage chain, in
# Verilator and in the simulator, for the full and the layout build, with and without the soft
# output, and a lint and design-rule run of the two units alone

TESTS += back

BACK_DIR := $(BUILD)/back
BACK_PROFILES := $(sort $(wildcard dv/tests/cases/profiles/*.hex))
BACK_PROFILES_LAYOUT := $(foreach file,$(BACK_PROFILES),$(if $(filter layout_%,$(notdir $(file))),$(file)))
BACK_PROFILES_FULL := $(filter-out $(BACK_PROFILES_LAYOUT),$(BACK_PROFILES))

# Checkers not yet in the shared list
BACK_CHECKERS := $(filter-out $(shell cat $(CHECK_LIST)),rtl/check/hv_syndrome_checker.sv \
  rtl/check/hv_egress_checker.sv rtl/check/hv_back_binds.sv)
BACK_SOURCES := $(MACRO_MODELS) -f $(PRIM_LIST) -f $(CHECK_LIST) -f dv/back/tb_back.f $(BACK_CHECKERS)
BACK_VERILATOR_SEEDS := 1 2 3

back.full.defines :=
back.full.profiles := $(BACK_PROFILES_FULL)
back.full.sim_seed := 4
back.layout.defines := +define+HV_LAYOUT
back.layout.profiles := $(BACK_PROFILES_LAYOUT)
back.layout.sim_seed := 5

# $(call back_size,SIZE)
define back_size
$(BACK_DIR)/profiles-$(1).txt: $(back.$(1).profiles)
	@mkdir -p $(BACK_DIR)
	@test -n "$(back.$(1).profiles)" || { echo "no profile for the $(1) build"; exit 1; }
	@printf '%s\n' $(back.$(1).profiles) > $$@
endef

.PHONY: test-back
$(foreach size,full layout, \
  $(eval $(call back_size,$(size))) \
  $(eval $(call verilator_model,$(BACK_DIR)/$(size),tb_back,$(back.$(size).defines) $(BACK_SOURCES))) \
  $(foreach seed,$(BACK_VERILATOR_SEEDS), \
    $(eval $(call verilator_test,back,$(size)-verilator-$(seed),$(BACK_DIR)/$(size),tb_back,$(seed), \
      +profiles=$(BACK_DIR)/profiles-$(size).txt)) \
    $(eval run-back-$(size)-verilator-$(seed): $(BACK_DIR)/profiles-$(size).txt)) \
  $(eval $(call test_run,back,$(size)-sim-$(back.$(size).sim_seed),$(BACK_DIR)/profiles-$(size).txt, \
    $(call sim_run,$(back.$(size).defines) $(BACK_SOURCES),tb_back,$(back.$(size).sim_seed)) \
    +profiles=$(BACK_DIR)/profiles-$(size).txt)))
$(eval $(call test_run,back,no-stats-sim-6,$(BACK_DIR)/profiles-full.txt, \
  $(call sim_run,-GSTATS_EN=0 $(BACK_SOURCES),tb_back,6) +profiles=$(BACK_DIR)/profiles-full.txt))
$(eval $(call test_run,back,no-soft-sim-7,$(BACK_DIR)/profiles-full.txt, \
  $(call sim_run,-GSOFT_EN=0 $(BACK_SOURCES),tb_back,7) +profiles=$(BACK_DIR)/profiles-full.txt))
$(eval $(call test_run,back,layout-no-soft-sim-8,$(BACK_DIR)/profiles-layout.txt, \
  $(call sim_run,+define+HV_LAYOUT -GSOFT_EN=0 $(BACK_SOURCES),tb_back,8) \
  +profiles=$(BACK_DIR)/profiles-layout.txt))

# Lint, format and design rules of the back end on its own, through a wrapper with flat ports
BACK_FORMAT := rtl/hv_syndrome.sv rtl/hv_egress.sv rtl/check/hv_syndrome_checker.sv \
  rtl/check/hv_egress_checker.sv rtl/check/hv_back_binds.sv $(sort $(wildcard dv/back/*.sv))

.PHONY: lint-back elab-back
lint-back:
	$(VERIBLE_FORMAT) --verify --inplace $(BACK_FORMAT)
	for define in "" +define+HV_LAYOUT; do \
	  for stats in 1 0; do \
	    for soft in 1 0; do \
	      $(VERILATOR) --lint-only -Wall --quiet $$define -GSTATS_EN=$$stats -GSOFT_EN=$$soft \
	        --top-module back_lint_top $(LINT_WAIVERS) dv/back/back_lint.vlt $(MACRO_MODELS) \
	        -f dv/back/back_lint.f -f $(CHECK_LIST) $(BACK_CHECKERS); \
	      $(SLANG) $(SLANG_FLAGS) $$define -G STATS_EN=$$stats -G SOFT_EN=$$soft --top back_lint_top \
	        $(MACRO_MODELS) -f dv/back/back_lint.f -f $(CHECK_LIST) $(BACK_CHECKERS); \
	    done; \
	  done; \
	done

elab-back:
	$(call elab_check,back_lint_top,dv/back/back_lint.f,,$(MACRO_MODELS),$(BACK_DIR)/elab)
	$(call elab_check,back_lint_top,dv/back/back_lint.f,STATS_EN=0,$(MACRO_MODELS),$(BACK_DIR)/elab-no-stats)
	$(call elab_check,back_lint_top,dv/back/back_lint.f,SOFT_EN=0,$(MACRO_MODELS),$(BACK_DIR)/elab-no-soft)
	$(call elab_check,back_lint_top,dv/back/back_lint_layout.f,,$(MACRO_MODELS),$(BACK_DIR)/elab-layout)
	$(call elab_check,back_lint_top,dv/back/back_lint_layout.f,SOFT_EN=0,$(MACRO_MODELS),$(BACK_DIR)/elab-layout-no-soft)
