# MUTANTS
# Each mutant build runs make -j2, but its Verilator step, link and test are single-threaded.
MUTANT_JOBS ?= 8

.PHONY: mutants

mutants:
	python3 dv/mutants/run.py --build $(BUILD)/mutants --jobs $(MUTANT_JOBS) --block gate,oe
