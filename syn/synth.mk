# ASAP7 synthesis and the smoke test with macro models, included by the Makefile

SYNTH_BUILD = $(BUILD)/synth
SYNTH_OE_BUILD = $(BUILD)/synth_oe
MACRO_BUILD = $(BUILD)/macros

.PHONY: synth synth-oe test-macros lint-macros

synth:
	syn/synth.sh $(SYNTH_BUILD)

# The order-entry engine at its default size, with its own constraints and path classes
synth-oe:
	syn/synth.sh $(SYNTH_OE_BUILD) prg_oe_top sta_oe.tcl

# The test runner skips +define+ lines in a file list, so the copy of rtl/ sets the define in a
# file of its own that is compiled first.
test-macros:
	rm -rf $(MACRO_BUILD)/rtl
	mkdir -p $(MACRO_BUILD)/rtl
	cp -r rtl/. $(MACRO_BUILD)/rtl
	echo '`define PRG_ASAP7_MACROS' > $(MACRO_BUILD)/rtl/prg_asap7_define.sv
	(echo rtl/prg_asap7_define.sv; grep -v '^[+-]' rtl/prg_asap7.f) > $(MACRO_BUILD)/rtl/prg.f
	python3 dv/run.py --rtl $(MACRO_BUILD)/rtl --build $(MACRO_BUILD)/top --only test_smoke \
	  --sets small,default

lint-macros:
	verilator --lint-only -Wall -Irtl -f rtl/prg_asap7.f --top-module prg_top $(PARAMS)
	slang --quiet --top prg_top -f rtl/prg_asap7.f -G ACCOUNTS=$(ACCOUNTS) -G INSTRUMENTS=$(INSTRUMENTS) \
	  -G OPEN_ORDERS=$(OPEN_ORDERS)
	for file in rtl/asap7/*.sv; do verible-verilog-format --verify $$file || exit 1; done
