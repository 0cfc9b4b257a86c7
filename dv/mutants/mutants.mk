# MUTANTS
# Each mutant build runs make -j2, but its Verilator step, link and test are single-threaded.
MUTANT_JOBS ?= 8
# Wall-clock limit of one mutant. The engine's connsched bench builds six models and runs 69
# tests, which took up to about 330 s per mutant on a loaded machine, so the limit leaves room
# for more load. A time-out is an error, never a kill.
MUTANT_TIMEOUT ?= 900

.PHONY: mutants

mutants:
	python3 dv/mutants/run.py --build $(BUILD)/mutants --jobs $(MUTANT_JOBS) --timeout $(MUTANT_TIMEOUT) \
	  --block gate,oe
