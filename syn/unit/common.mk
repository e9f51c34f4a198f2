# Settings shared by the unit layout configs

export PLATFORM = asap7

REPO_ROOT := $(abspath $(dir $(DESIGN_CONFIG))/../..)

export NUM_CORES ?= 3

# Design sources, in the order of the shipped file list
export VERILOG_FILES = $(addprefix $(REPO_ROOT)/,$(filter $(addprefix rtl/,$(UNIT_FILES)), \
  $(shell grep -v '^\s*$$' $(REPO_ROOT)/rtl/yl_toe.f)))
export VERILOG_INCLUDE_DIRS = $(REPO_ROOT)/rtl
export VERILOG_DEFINES = -D YL_ASAP7 -D SYNTHESIS

# Constraints of the top, applied to the unit's own ports
export TOP_SDC_FILE = $(REPO_ROOT)/syn/constraint.sdc
export SDC_FILE = $(REPO_ROOT)/syn/unit/unit.sdc
CLOCK_PERIOD_RULE = 's/^set\s+clk_period\s+(\S+).*/\1/p'
export ABC_CLOCK_PERIOD_IN_PS := $(shell sed -nE $(CLOCK_PERIOD_RULE) $(TOP_SDC_FILE))

# Front end, mapping and corners as for the top
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2
