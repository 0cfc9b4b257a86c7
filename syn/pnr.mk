# Place and route of the small build unit by unit, its gate-level test and placement of the
# default build

PNR_BUILD = $(BUILD)/pnr
PNR_DEFAULT_BUILD = $(BUILD)/default
PNR_OE_BUILD = $(BUILD)/pnr_oe
PNR_UNITS = prg_ingress prg_ref prg_check prg_oot prg_ledger prg_rate prg_egress prg_csr

.PHONY: pnr pnr-units pnr-report pnr-cross gls gls-sdf-slow gls-sdf-fast pnr-default-place pnr-oe

# make -j2 pnr lays out two units at a time; NUM_CORES sets the threads of each layout (2 unless
# given). Detailed routing of prg_ledger and prg_oot takes up to 8.1 and 7.2 GB.
pnr: pnr-units
	syn/pnr_report.py $(PNR_BUILD) $(PNR_UNITS)
	syn/pnr_cross.py $(PNR_BUILD) $(PNR_UNITS)

pnr-units: $(addprefix pnr-unit-,$(PNR_UNITS))

pnr-unit-%:
	NUM_CORES=$${NUM_CORES:-2} syn/pnr.sh $(PNR_BUILD)/$* small finish PRG_UNIT=$*

pnr-report:
	syn/pnr_report.py $(PNR_BUILD) $(PNR_UNITS)

# Times prg_top assembled from the routed units, working in PNR_BUILD/cross
pnr-cross:
	syn/pnr_cross.py $(PNR_BUILD) $(PNR_UNITS)

gls:
	python3 dv/gls.py --units $(PNR_BUILD) --build $(BUILD)/gls

# The same tests with the routed delays of every unit, at the slow or the fast corner
gls-sdf-slow gls-sdf-fast: gls-sdf-%:
	python3 dv/gls.py --units $(PNR_BUILD) --sdf $* --build $(BUILD)/gls-sdf-$*

pnr-default-place:
	NUM_CORES=$${NUM_CORES:-2} syn/pnr.sh $(PNR_DEFAULT_BUILD) default place
	syn/pnr.sh $(PNR_DEFAULT_BUILD) default run RUN_SCRIPT=$(CURDIR)/syn/place_report.tcl \
	  RUN_LOG_NAME_STEM=prg_place_report


# The order-entry engine whole at its smallest tested size, 4 connections of 2,048 bytes
pnr-oe:
	NUM_CORES=$${NUM_CORES:-2} syn/pnr.sh $(PNR_OE_BUILD) small finish PRG_UNIT=prg_oe_top \
	  PRG_CONNECTIONS=4 PRG_SEND_BUFFER=2048
