# OpenROAD flow configuration shared by every unit; UNIT and UNIT_SOURCES come from the Makefile
export PLATFORM = asap7
export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)
export VERILOG_FILES = $(UNIT_SOURCES)
export SDC_FILE = $(SYN_DIR)/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =
export SYNTH_HIERARCHICAL = 1

# RAM wrappers over 4,096 bits are built from the fakeregfile macros
MACRO_NAMES = fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(MACRO_NAMES),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACRO_NAMES),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION ?= 50
export PLACE_DENSITY ?= 0.60
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
export TNS_END_PERCENT = 100

# syn/slack.tcl prints the figures we use, and the flow's metrics report takes longer than
# the floorplan repair on the larger units
export SKIP_REPORT_METRICS = 1

# Reduced layouts pass their sizes to the top module
export VERILOG_TOP_PARAMS ?=

# The PKA's microcode ROM is 26,624 bits and has no macro, so it stays in cells
ifneq ($(filter arr_pka arr_pka_seq,$(UNIT)),)
export SYNTH_MEMORY_MAX_BITS = 32768
endif

# Hold repair may buffer every input path (syn/repair_hold.tcl)
export PRE_CTS_TCL = $(SYN_DIR)/repair_hold.tcl
export PRE_GLOBAL_ROUTE_TCL = $(SYN_DIR)/repair_hold.tcl

# The hash dispatcher and the SA record data path carry whole states and records on their
# ports, so their dies are sized by their pins
ifeq ($(UNIT),arr_hash_dispatch)
export CORE_UTILIZATION = 14
endif
ifeq ($(UNIT),arr_sa_record)
export CORE_UTILIZATION = 16
endif

# At the default density the replay checker's layout left 461 global routing overflows
ifeq ($(UNIT),arr_esp_replay)
export CORE_UTILIZATION = 30
export PLACE_DENSITY = 0.45
endif
