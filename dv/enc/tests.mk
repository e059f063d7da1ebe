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
ENC_SOURCES := $(MACRO_MODELS) -f $(PRIM_LIST) -f $(CHECK_LIST) $(ENC_CHECKERS) -f dv/enc/tb_enc.f
ENC_CFLAGS := -CFLAGS -I$(CURDIR)/dv/model -CFLAGS -O1

ENC_VERILATOR_SEEDS := 1 2
ENC_FRAMES := 120
# The simulator runs fewer frames, and once without shortening
ENC_SIM_FRAMES := 40

# $(call enc_size,NAME,DEFINES,PROFILES,VERILATOR_SEEDS,SIMULATOR_SEED)
define enc_size
	@test -n "$(3)" || { echo "no profile for the $(1) build"; exit 1; }
	@printf '%s\n' $(3) > $(ENC_DIR)/profiles-$(1).txt
	$(call verilator_binary,$(2) $(ENC_SOURCES) $(ENC_CFLAGS) $(ENC_DPI),tb_enc,$(ENC_DIR)/$(1)) \
	  > $(ENC_DIR)/$(1)-build.log 2>&1 || { cat $(ENC_DIR)/$(1)-build.log; exit 1; }
	for seed in $(4); do \
	  $(call expect_pass,$(call verilator_run,$(ENC_DIR)/$(1),tb_enc,$$seed) +seed=$$seed \
	    +frames=$(ENC_FRAMES) +long +profiles=$(ENC_DIR)/profiles-$(1).txt,$(ENC_DIR)/$(1)-verilator-$$seed.log); \
	done
	$(call expect_pass,$(call sim_run,$(2) $(ENC_SOURCES) -Idv/model $(ENC_DPI),tb_enc,$(5)) +seed=$(5) \
	  +frames=$(ENC_SIM_FRAMES) +profiles=$(ENC_DIR)/profiles-$(1).txt,$(ENC_DIR)/$(1)-sim-$(5).log)
endef

.PHONY: test-enc
test-enc:
	@mkdir -p $(ENC_DIR)
	$(call enc_size,full,,$(ENC_PROFILES_FULL),$(ENC_VERILATOR_SEEDS),3)
	$(call enc_size,layout,+define+HV_LAYOUT,$(ENC_PROFILES_LAYOUT),1,4)
	$(call expect_pass,$(call sim_run,-GSHORTENING=0 $(ENC_SOURCES) -Idv/model $(ENC_DPI),tb_enc,5) \
	  +seed=5 +frames=$(ENC_SIM_FRAMES) +profiles=$(ENC_DIR)/profiles-full.txt,$(ENC_DIR)/unshortened-sim-5.log)
	@echo PASS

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
