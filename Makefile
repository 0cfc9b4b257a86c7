# Albany-PTR make targets

RTL_FILES := $(shell cat rtl/prg.f)
BUILD ?= build
ACCOUNTS ?= 16
INSTRUMENTS ?= 1024
OPEN_ORDERS ?= 4096
PARAMS := -GACCOUNTS=$(ACCOUNTS) -GINSTRUMENTS=$(INSTRUMENTS) -GOPEN_ORDERS=$(OPEN_ORDERS)
OE_FILES := $(shell cat rtl/prg_oe.f)
CONNECTIONS ?= 8
SEND_BUFFER ?= 4096
OE_PARAMS := -GCONNECTIONS=$(CONNECTIONS) -GSEND_BUFFER=$(SEND_BUFFER)

.PHONY: all lint lint-rtl lint-oe elab elab-gate elab-oe test test-top test-unit test-oe-unit test-oe clean

all: lint elab test

include syn/synth.mk
include dv/coverage/coverage.mk
include dv/mutants/mutants.mk
include formal/formal.mk
include syn/pnr.mk
include model/model.mk

# LINT
lint: lint-rtl lint-oe lint-macros lint-params

lint-rtl:
	verilator --lint-only -Wall -Irtl -f rtl/prg.f --top-module prg_top $(PARAMS)
	slang --quiet --top prg_top -f rtl/prg.f -G ACCOUNTS=$(ACCOUNTS) -G INSTRUMENTS=$(INSTRUMENTS) -G OPEN_ORDERS=$(OPEN_ORDERS)
	for file in $(RTL_FILES) $(wildcard dv/unit/*/*.sv); do verible-verilog-format --verify $$file || exit 1; done

# The engine's default build and its largest and smallest sizes
lint-oe:
	verilator --lint-only -Wall -Irtl -f rtl/prg_oe.f --top-module prg_oe_top $(OE_PARAMS)
	verilator --lint-only -Wall -Irtl -f rtl/prg_oe.f --top-module prg_oe_top -GCONNECTIONS=32 -GSEND_BUFFER=16384
	verilator --lint-only -Wall -Irtl -f rtl/prg_oe.f --top-module prg_oe_top -GCONNECTIONS=4 -GSEND_BUFFER=2048
	slang --quiet --top prg_oe_top -f rtl/prg_oe.f -G CONNECTIONS=$(CONNECTIONS) -G SEND_BUFFER=$(SEND_BUFFER)
	for file in $(OE_FILES) $(wildcard dv/oe_unit/*/*.sv) $(wildcard dv/oe/tb/*.sv); do verible-verilog-format --verify $$file || exit 1; done

.PHONY: lint-params
lint-params:
	dv/lint/param_check.sh

# ELABORATION
elab: elab-gate elab-oe

elab-gate:
	mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/yosys.log -p "read_slang -D SYNTHESIS -f rtl/prg.f --top prg_top \
	  -G ACCOUNTS=$(ACCOUNTS) -G INSTRUMENTS=$(INSTRUMENTS) -G OPEN_ORDERS=$(OPEN_ORDERS); \
	  hierarchy -check -top prg_top; tee -o $(BUILD)/elab/check.txt script syn/elab.ys"

elab-oe:
	mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/yosys_oe.log -p "read_slang -D SYNTHESIS -f rtl/prg_oe.f --top prg_oe_top \
	  -G CONNECTIONS=$(CONNECTIONS) -G SEND_BUFFER=$(SEND_BUFFER); \
	  hierarchy -check -top prg_oe_top; tee -o $(BUILD)/elab/check_oe.txt script syn/elab.ys"

# TESTS
# The tests run on coverage builds, so make coverage only merges and checks the data they leave.
TEST_BUILD = $(BUILD)
TEST_JOBS ?= 8

test: test-unit test-top test-oe-unit test-oe test-adapter

test-top:
	python3 dv/run.py --build $(TEST_BUILD)/top --coverage --jobs $(TEST_JOBS)

test-unit:
	python3 dv/unit/run.py $(TEST_BUILD)/unit --coverage --jobs $(TEST_JOBS)

test-oe-unit:
	python3 dv/oe_unit/run.py --build $(TEST_BUILD)/oe_unit --coverage --jobs $(TEST_JOBS)

test-oe:
	python3 dv/oe/run.py --build $(TEST_BUILD)/oe --coverage --jobs $(TEST_JOBS)

# The gate and the engine joined as the adapter, in a testbench top
.PHONY: test-adapter
test-adapter:
	python3 dv/adapter/run.py --build $(TEST_BUILD)/adapter --jobs $(TEST_JOBS)

clean:
	rm -rf $(BUILD)

# Prints a variable, for example make -s print-FORMAL_PIECES for the CI script
print-%:
	@echo $($*)
