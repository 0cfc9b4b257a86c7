# MUTANTS
# Each mutant build runs make -j2, but its Verilator step, link and test are single-threaded.
MUTANT_JOBS ?= 8
# Wall-clock limit of one mutant. The engine's connsched bench builds six models and runs 78
# tests, and with eight mutant jobs on an 8-core machine it ran past 900 s, its unmutated baseline
# too, so the limit leaves room for that load. A time-out is an error, never a kill.
MUTANT_TIMEOUT ?= 2400

.PHONY: mutants

mutants:
	python3 dv/mutants/run.py --build $(BUILD)/mutants --jobs $(MUTANT_JOBS) --timeout $(MUTANT_TIMEOUT) \
	  --block gate,oe
