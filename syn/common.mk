# Flow settings shared by every ASAP7 run

export PLATFORM = asap7

REPO_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# Design sources
export VERILOG_FILES = $(addprefix $(REPO_ROOT)/,$(shell grep -v '^\s*$$' $(REPO_ROOT)/rtl/yl_toe.f))
export VERILOG_INCLUDE_DIRS = $(REPO_ROOT)/rtl
export VERILOG_DEFINES = -D YL_ASAP7 -D SYNTHESIS

# Front end and mapping
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc

# Map adders with the flow's Kogge-Stone carry logic, not the platform full-adder cells
export ADDER_MAP_FILE :=

# Corners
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

# Clock period for ABC in the layout runs, read from the top constraints
CLOCK_PERIOD_RULE = 's/^set\s+clk_period\s+(\S+).*/\1/p'
CLOCK_PERIOD_PS := $(shell sed -nE $(CLOCK_PERIOD_RULE) $(REPO_ROOT)/syn/constraint.sdc)
