# Encoder unit test against the reference model, in Verilator and in the simulator, for the full
# and the layout build, and a lint and design-rule run of the encoder alone

TESTS += enc

ENC_DIR := $(BUILD)/enc
# The model library without its command-line harness
ENC_MODEL := $(filter-out dv/model/hv_harness.cpp,$(sort $(wildcard dv/model/*.cpp)))
ENC_DPI := dv/enc/tb_enc_dpi.cpp $(ENC_MODEL)
ENC_PROFILES := $(sort $(wildcard dv/tests/cases/profiles/*.hex dv/tests/cases/model/*.hex))
ENC_PROFILES_LAYOUT := $(foreach file,$(ENC_PROFILES),$(if $(filter layout_%,$(notdir $(file))),$(file)))
ENC_PROFILES_FULL := $(filter-out $(ENC_PROFILES_LAYOUT),$(ENC_PROFILES))

# Checkers not yet in the shared list
ENC_CHECKERS := $(filter-out $(shell cat $(CHECK_LIST)),rtl/check/hv_encoder_checker.sv \
  rtl/check/hv_encoder_binds.sv)
ENC_SOURCES := $(MACRO_MODELS) -f $(PRIM_LIST) -f $(CHECK_LIST) -f dv/enc/tb_enc.f $(ENC_CHECKERS)
ENC_CFLAGS := -CFLAGS -I$(CURDIR)/dv/model

ENC_VERILATOR_SEEDS := 1 2
ENC_FRAMES := 120
# The simulator runs fewer frames, and once without shortening
ENC_SIM_FRAMES := 40

enc.full.defines :=
enc.full.profiles := $(ENC_PROFILES_FULL)
enc.full.seeds := $(ENC_VERILATOR_SEEDS)
enc.full.sim_seed := 3
enc.layout.defines := +define+HV_LAYOUT
enc.layout.profiles := $(ENC_PROFILES_LAYOUT)
enc.layout.seeds := 1
enc.layout.sim_seed := 4

# $(call enc_size,SIZE)
define enc_size
$(ENC_DIR)/profiles-$(1).txt: $(enc.$(1).profiles)
	@mkdir -p $(ENC_DIR)
	@test -n "$(enc.$(1).profiles)" || { echo "no profile for the $(1) build"; exit 1; }
	@printf '%s\n' $(enc.$(1).profiles) > $$@
endef

.PHONY: test-enc
$(foreach size,full layout, \
  $(eval $(call enc_size,$(size))) \
  $(eval $(call verilator_model,$(ENC_DIR)/$(size),tb_enc,$(enc.$(size).defines) $(ENC_SOURCES) \
    $(ENC_CFLAGS) $(ENC_DPI))) \
  $(foreach seed,$(enc.$(size).seeds), \
    $(eval $(call verilator_test,enc,$(size)-verilator-$(seed),$(ENC_DIR)/$(size),tb_enc,$(seed), \
      +seed=$(seed) +frames=$(ENC_FRAMES) +long +profiles=$(ENC_DIR)/profiles-$(size).txt)) \
    $(eval run-enc-$(size)-verilator-$(seed): $(ENC_DIR)/profiles-$(size).txt)) \
  $(eval $(call test_run,enc,$(size)-sim-$(enc.$(size).sim_seed),$(ENC_DIR)/profiles-$(size).txt, \
    $(call sim_run,$(enc.$(size).defines) $(ENC_SOURCES) -Idv/model $(ENC_DPI),tb_enc,$(enc.$(size).sim_seed)) \
    +seed=$(enc.$(size).sim_seed) +frames=$(ENC_SIM_FRAMES) +profiles=$(ENC_DIR)/profiles-$(size).txt)))
$(eval $(call test_run,enc,unshortened-sim-5,$(ENC_DIR)/profiles-full.txt, \
  $(call sim_run,-GSHORTENING=0 $(ENC_SOURCES) -Idv/model $(ENC_DPI),tb_enc,5) \
  +seed=5 +frames=$(ENC_SIM_FRAMES) +profiles=$(ENC_DIR)/profiles-full.txt))

# Lint, format and design rules of the encoder on its own, through a wrapper with flat ports
ENC_FORMAT := $(sort $(wildcard rtl/hv_enc*.sv rtl/check/hv_encoder_*.sv dv/enc/*.sv))

.PHONY: lint-enc elab-enc
lint-enc:
	$(VERIBLE_FORMAT) --verify --inplace $(ENC_FORMAT)
	for define in "" +define+HV_LAYOUT; do \
	  $(VERILATOR) --lint-only -Wall --quiet $$define --top-module enc_lint_top $(LINT_WAIVERS) \
	    dv/enc/enc_lint.vlt $(MACRO_MODELS) -f dv/enc/enc_lint.f -f $(CHECK_LIST) $(ENC_CHECKERS); \
	  $(SLANG) $(SLANG_FLAGS) $$define --top enc_lint_top $(MACRO_MODELS) -f dv/enc/enc_lint.f \
	    -f $(CHECK_LIST) $(ENC_CHECKERS); \
	done

elab-enc:
	$(call elab_check,enc_lint_top,dv/enc/enc_lint.f,,$(MACRO_MODELS),$(ENC_DIR)/elab)
