# One-line RTL faults from dv/mutants/mutants.tsv, run against the test named in each row

# Units whose own tests pass; their rows run in CI
MUTANT_UNITS := stage arith regs sched back enc

.PHONY: mutants
mutants:
	dv/mutants/run.sh dv/mutants/mutants.tsv $(MUTANT_UNITS)
