export PLATFORM = asap7

# The whole gate unless the caller names one of its units or the order-entry engine (prg_oe_top)
PRG_UNIT ?= prg_top
export DESIGN_NAME = $(PRG_UNIT)
export DESIGN_NICKNAME = $(PRG_UNIT)

PRG_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)

# DESIGN
# The order-entry engine and its units have their own file list and constraints
PRG_BLOCK = $(if $(filter prg_oe_%,$(PRG_UNIT)),oe,gate)
PRG_FILE_LIST_gate = rtl/prg.f
PRG_FILE_LIST_oe = rtl/prg_oe.f
PRG_SDC_gate = syn/constraints.sdc
PRG_SDC_oe = syn/constraints_oe.sdc
export VERILOG_FILES = $(addprefix $(PRG_ROOT)/,$(shell grep -v '^[+-]' $(PRG_ROOT)/$(PRG_FILE_LIST_$(PRG_BLOCK))))
export VERILOG_DEFINES = -D PRG_ASAP7_MACROS
# The default build unless the caller names a smaller size
PRG_ACCOUNTS ?= 16
PRG_INSTRUMENTS ?= 1024
PRG_OPEN_ORDERS ?= 4096
PRG_SIZES_3 = ACCOUNTS $(PRG_ACCOUNTS) INSTRUMENTS $(PRG_INSTRUMENTS) OPEN_ORDERS $(PRG_OPEN_ORDERS)
PRG_SIZES_2 = ACCOUNTS $(PRG_ACCOUNTS) INSTRUMENTS $(PRG_INSTRUMENTS)
PRG_SIZES_1 = ACCOUNTS $(PRG_ACCOUNTS)
PRG_PARAMS_prg_top = $(PRG_SIZES_3)
PRG_PARAMS_prg_csr = $(PRG_SIZES_3)
PRG_PARAMS_prg_oot = $(PRG_SIZES_3)
PRG_PARAMS_prg_ingress = $(PRG_SIZES_2)
PRG_PARAMS_prg_ref = $(PRG_SIZES_2)
PRG_PARAMS_prg_ledger = $(PRG_SIZES_2)
PRG_PARAMS_prg_check = $(PRG_SIZES_1)
PRG_PARAMS_prg_rate = $(PRG_SIZES_1)
PRG_PARAMS_prg_egress =
# The engine's default build
PRG_CONNECTIONS ?= 8
PRG_SEND_BUFFER ?= 4096
PRG_PARAMS_prg_oe_top = CONNECTIONS $(PRG_CONNECTIONS) SEND_BUFFER $(PRG_SEND_BUFFER)
export VERILOG_TOP_PARAMS = $(PRG_PARAMS_$(PRG_UNIT))
export SDC_FILE = $(PRG_ROOT)/$(PRG_SDC_$(PRG_BLOCK))

# SYNTHESIS
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

# MACROS
PRG_MACROS = fakeram7_64x21 fakeram7_256x32 fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(PRG_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PRG_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN AND PLACEMENT
# prg_ref's twelve macros and their halos take 44% of a core sized for 35%, and detailed
# placement found no site for 26 cells between them, so it gets a larger core.
PRG_UTILIZATION_prg_ref = 25
export CORE_UTILIZATION ?= $(or $(PRG_UTILIZATION_$(PRG_UNIT)),35)

# The macro placer packed prg_ledger's 24 tiles into one block, and clock tree synthesis put a
# leaf buffer for their clock pins inside it, further from a legal site than detailed placement
# may move a cell (at 35% and at 30% utilization). The fixed grid leaves a row channel under
# every row of tiles instead.
PRG_MACRO_GRID_prg_ledger = $(PRG_ROOT)/syn/macro_grid.tcl
# The same happened to the engine's clock tree between its 22 placed macros.
PRG_MACRO_GRID_prg_oe_top = $(PRG_ROOT)/syn/macro_grid.tcl
ifneq ($(PRG_MACRO_GRID_$(PRG_UNIT)),)
export MACRO_PLACEMENT_TCL ?= $(PRG_MACRO_GRID_$(PRG_UNIT))
endif
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.58
export TNS_END_PERCENT = 100

# TIMING REPAIR
# Inputs need about 500 ps of hold delay against the clock tree latency, and i_rst_n and the
# output treadys also reach ready and valid outputs through logic alone. Hold repair must keep
# 150 ps of setup slack, so that less of its delay lands on the trunk shared with those
# port-to-port paths (at 0 ps, o_fwd_tvalid failed setup by 5 ps after clock tree synthesis).
# The 10 ps of hold margin covers the change from placement to routing parasitics.
export SETUP_SLACK_MARGIN = 150
export HOLD_SLACK_MARGIN = 10
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL = $(PRG_ROOT)/syn/cts_repair.tcl
