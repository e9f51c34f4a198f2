# Unit layout on ASAP7

export PLATFORM = asap7
export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)

REPO_ROOT := $(abspath $(dir $(DESIGN_CONFIG))/../..)

export NUM_CORES ?= 3

# Design sources
# The whole file list is read and the front end elaborates only the unit below its top.
export VERILOG_FILES = $(addprefix $(REPO_ROOT)/,$(shell grep -v '^\s*$$' $(REPO_ROOT)/rtl/yl_toe.f))
export VERILOG_INCLUDE_DIRS = $(REPO_ROOT)/rtl
export VERILOG_DEFINES = -D YL_ASAP7 -D SYNTHESIS

# Constraints
export TOP_SDC_FILE = $(REPO_ROOT)/syn/constraint.sdc
export SDC_FILE = $(REPO_ROOT)/syn/unit/unit.sdc
CLOCK_PERIOD_RULE = 's/^set\s+clk_period\s+(\S+).*/\1/p'
export ABC_CLOCK_PERIOD_IN_PS := $(shell sed -nE $(CLOCK_PERIOD_RULE) $(TOP_SDC_FILE))

# Front end, mapping and corners
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Memory macros
RAM_MACROS = fakeram_256x128 fakeram7_64x256 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(RAM_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(RAM_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Floorplan
# A unit whose pins outnumber its cells gets a die sized for its perimeter.
# yl_rtx_timers keeps the 40 % die, which has room for its pins one track apart.
export PLACE_DENSITY = 0.60
ifeq ($(UNIT),yl_rx_parse)
export DIE_AREA = 0 0 120 120
export CORE_AREA = 4 4 116 116
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
else ifeq ($(UNIT),yl_tx_sched)
export DIE_AREA = 0 0 150 150
export CORE_AREA = 4 4 146 146
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
else ifeq ($(UNIT),yl_tcp_state)
export CORE_UTILIZATION = 25
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
else ifeq ($(UNIT),yl_rtx_timers)
export CORE_UTILIZATION = 40
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
else
export CORE_UTILIZATION = 40
endif
