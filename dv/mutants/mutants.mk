# MUTANTS
MUTANT_JOBS ?= 4

.PHONY: mutants

mutants:
	python3 dv/mutants/run.py --build $(BUILD)/mutants --jobs $(MUTANT_JOBS)
