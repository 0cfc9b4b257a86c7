# Place and route of the small build, its gate-level test and placement of the default build

PNR_BUILD = $(BUILD)/pnr
PNR_DEFAULT_BUILD = $(BUILD)/default
PNR_RESULTS = flow/results/asap7/prg_top/base

.PHONY: pnr pnr-report gls pnr-default-place

pnr:
	syn/pnr.sh $(PNR_BUILD) small finish
	syn/pnr_report.py $(PNR_BUILD)

pnr-report:
	syn/pnr_report.py $(PNR_BUILD)

gls:
	python3 dv/gls.py $(PNR_BUILD)/$(PNR_RESULTS)/6_final.v --build $(BUILD)/gls

pnr-default-place:
	NUM_CORES=2 syn/pnr.sh $(PNR_DEFAULT_BUILD) default place
	syn/pnr.sh $(PNR_DEFAULT_BUILD) default run RUN_SCRIPT=$(CURDIR)/syn/place_report.tcl \
	  RUN_LOG_NAME_STEM=prg_place_report
