# deliberate one-line faults, each run against its unit's test on a copy of the tree
MUTANT_JOBS ?= 4

.PHONY: mutants
mutants:
	MUTANT_JOBS=$(MUTANT_JOBS) dv/mutants/run.sh
