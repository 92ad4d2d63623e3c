# One-line RTL faults run against the unit tests

MUTANT_JOBS ?= $(shell nproc)
MUTANT_TIMEOUT ?= 900

.PHONY: mutants
mutants:
	MUTANT_JOBS=$(MUTANT_JOBS) MUTANT_TIMEOUT=$(MUTANT_TIMEOUT) MAKE=$(MAKE) bash dv/mutants/run.sh

.PHONY: mutants-check
mutants-check:
	bash dv/mutants/check.sh
