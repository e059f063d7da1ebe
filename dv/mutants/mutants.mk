# One-line RTL faults from dv/mutants/mutants.tsv, run against the test named in each row

# Units whose own tests pass; their rows run in CI
MUTANT_UNITS := stage arith regs sched back enc bond_shell bond_lane bond_top bch_enc bch_syndrome \
  bch_buffer bch_keq bch_chien bch_dec_out bch_regs
MUTANT_TABLE := dv/mutants/mutants.tsv
MUTANT_DIR := $(BUILD)/mutants
MUTANT_ROWS := $(shell dv/mutants/run.sh --rows $(MUTANT_TABLE) $(MUTANT_UNITS))
CI_TARGETS += mutants

# Each row runs its test in its own copy of the tree, as one job of this make
.PHONY: mutants $(addprefix mutant-,$(MUTANT_ROWS))
$(addprefix mutant-,$(MUTANT_ROWS)): mutant-%:
	@mkdir -p $(MUTANT_DIR)
	+@dv/mutants/run.sh --row $(MUTANT_TABLE) $* > $(MUTANT_DIR)/m$*.result

# A row whose target fails still gets its line in the summary, which then fails
mutants:
	@rm -f $(MUTANT_DIR)/*.result
	@status=0; \
	  $(MAKE) --no-print-directory -k $(PARALLEL) $(addprefix mutant-,$(MUTANT_ROWS)) || status=$$?; \
	  dv/mutants/run.sh --summary $(foreach row,$(MUTANT_ROWS),$(MUTANT_DIR)/m$(row).result) && \
	  exit $$status

# Planted faults: each shows that a check fires where it should; not part of CI
PLANTED := $(shell awk -F'\t' 'NR > 1 { print $$1 }' dv/mutants/planted.tsv)
.PHONY: $(addprefix planted-,$(PLANTED))
$(addprefix planted-,$(PLANTED)): planted-%:
	+dv/mutants/plant.sh dv/mutants/planted.tsv $* $(PARALLEL)

# Stage runs in the simulator at the layout size, for the stage rows. The full-size stage testbench
# takes minutes and close to 3 GB to compile in the simulator, once for every row. These runs stop
# at the testbench's first error as well as at the first failed assertion. They are not part of
# test-stage, and test-stage-sim-layout runs them on the design.
STAGE_LAYOUT_DIR := $(STAGE_DIR)/sim-layout
STAGE_LAYOUT_DPI := $(STAGE_LAYOUT_DIR)/tb_stage_dpi
stage_sim_layout_command = $(call sim_run,$(call STAGE_SOURCES,layout) -sv_lib $(STAGE_LAYOUT_DPI) \
  +seed=$(1) $(2) +stop_at_error +profiles=$(STAGE_LAYOUT_DIR)/profiles.txt,tb_stage,$(1))

# The model library and the profile list are built apart from the stage test's, because CI runs
# this table and the tests side by side in separate makes
$(STAGE_LAYOUT_DPI).so: $(STAGE_DPI) $(wildcard dv/model/*.h)
	@mkdir -p $(@D)
	$(STAGE_CXX) -std=c++17 -O1 -shared -fPIC -Idv/model -I$(STAGE_SVDPI) -o $@ $(STAGE_DPI)

$(STAGE_LAYOUT_DIR)/profiles.txt: $(STAGE_PROFILES)
	@mkdir -p $(@D)
	@printf '%s\n' $(STAGE_PROFILES) > $@

# $(call stage_sim_layout,RUN,SEED,PLUSARGS)
define stage_sim_layout
test-stage-sim-layout: run-stage-sim-layout-$(1)
.PHONY: run-stage-sim-layout-$(1)
run-stage-sim-layout-$(1): $(STAGE_LAYOUT_DIR)/profiles.txt $(STAGE_LAYOUT_DPI).so
	@start=$$$$(date +%s); \
	  $$(call expect_pass,$$(call stage_sim_layout_command,$(2),$(3)),$(STAGE_LAYOUT_DIR)/$(1).log); \
	  echo "passed  stage sim-layout-$(1) ($$$$(($$$$(date +%s) - start)) s)"
endef

.PHONY: test-stage-sim-layout
$(eval $(call stage_sim_layout,3,3,+short))
$(eval $(call stage_sim_layout,ecc-double,10,+ecc=double))
$(eval $(call stage_sim_layout,gate,13,+short +gate))

# A run that fails on the design would kill every row, so the table starts only once the three pass
mutants: test-stage-sim-layout
