# One-line RTL faults from dv/mutants/mutants.tsv, run against the test named in each row

# Units whose own tests pass; their rows run in CI
MUTANT_UNITS := stage arith regs sched back enc bond_shell bond_lane bond_top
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
	@status=0; $(MAKE) --no-print-directory -k $(PARALLEL) $(addprefix mutant-,$(MUTANT_ROWS)) || status=$$?; \
	  dv/mutants/run.sh --summary $(foreach row,$(MUTANT_ROWS),$(MUTANT_DIR)/m$(row).result) && exit $$status

# Planted faults: each shows that a check fires where it should; not part of CI
PLANTED := $(shell awk -F'\t' 'NR > 1 { print $$1 }' dv/mutants/planted.tsv)
.PHONY: $(addprefix planted-,$(PLANTED))
$(addprefix planted-,$(PLANTED)): planted-%:
	+dv/mutants/plant.sh dv/mutants/planted.tsv $* $(PARALLEL)

