# Albany-PTR make targets

RTL_FILES := $(shell cat rtl/prg.f)
BUILD ?= build
ACCOUNTS ?= 16
INSTRUMENTS ?= 1024
OPEN_ORDERS ?= 4096
PARAMS := -GACCOUNTS=$(ACCOUNTS) -GINSTRUMENTS=$(INSTRUMENTS) -GOPEN_ORDERS=$(OPEN_ORDERS)

.PHONY: all lint lint-rtl elab test test-top test-unit clean

all: lint elab test

include syn/synth.mk
include dv/coverage/coverage.mk
include dv/mutants/mutants.mk
include formal/formal.mk
include syn/pnr.mk

# LINT
lint: lint-rtl lint-macros lint-params

lint-rtl:
	verilator --lint-only -Wall -Irtl -f rtl/prg.f --top-module prg_top $(PARAMS)
	slang --quiet --top prg_top -f rtl/prg.f -G ACCOUNTS=$(ACCOUNTS) -G INSTRUMENTS=$(INSTRUMENTS) -G OPEN_ORDERS=$(OPEN_ORDERS)
	for file in $(RTL_FILES) $(wildcard dv/unit/*/*.sv); do verible-verilog-format --verify $$file || exit 1; done

.PHONY: lint-params
lint-params:
	dv/lint/param_check.sh

# ELABORATION
elab:
	mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/yosys.log -p "read_slang -D SYNTHESIS -f rtl/prg.f --top prg_top \
	  -G ACCOUNTS=$(ACCOUNTS) -G INSTRUMENTS=$(INSTRUMENTS) -G OPEN_ORDERS=$(OPEN_ORDERS); \
	  tee -o $(BUILD)/elab/check.txt script syn/elab.ys"

# TESTS
# The tests run on coverage builds, so make coverage only merges and checks the data they leave.
TEST_BUILD = $(BUILD)
TEST_JOBS ?= 8

test: test-unit test-top

test-top:
	python3 dv/run.py --build $(TEST_BUILD)/top --coverage --jobs $(TEST_JOBS)

test-unit:
	python3 dv/unit/run.py $(TEST_BUILD)/unit --coverage --jobs $(TEST_JOBS)

clean:
	rm -rf $(BUILD)

# Prints a variable, for example make -s print-FORMAL_PIECES for the CI script
print-%:
	@echo $($*)
