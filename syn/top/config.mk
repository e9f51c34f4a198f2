# Reduced top layout on ASAP7

export PLATFORM = asap7
export DESIGN_NAME = yl_toe
export DESIGN_NICKNAME = yl_toe

# Session count
# Every per-session table and bank shrinks with the session count, and the rest of the
# design (templates, receive FIFO, MACs) keeps its full size.
TOP_SESSIONS ?= 2
export VERILOG_TOP_PARAMS = NumSessions $(TOP_SESSIONS)

REPO_ROOT := $(abspath $(dir $(DESIGN_CONFIG))/../..)

export NUM_CORES ?= 3

# Design sources
export VERILOG_FILES = $(addprefix $(REPO_ROOT)/,$(shell grep -v '^\s*$$' $(REPO_ROOT)/rtl/yl_toe.f))
export VERILOG_INCLUDE_DIRS = $(REPO_ROOT)/rtl
export VERILOG_DEFINES = -D YL_ASAP7 -D SYNTHESIS

# Constraints of the top
export SDC_FILE = $(REPO_ROOT)/syn/constraint.sdc
CLOCK_PERIOD_RULE = 's/^set\s+clk_period\s+(\S+).*/\1/p'
export ABC_CLOCK_PERIOD_IN_PS := $(shell sed -nE $(CLOCK_PERIOD_RULE) $(SDC_FILE))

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
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.60
