# Reduced top layout on ASAP7

include $(dir $(DESIGN_CONFIG))../common.mk

export DESIGN_NAME = yl_toe
export DESIGN_NICKNAME = yl_toe

# Session count
# Every per-session table and bank shrinks with the session count. The bank writers, the
# speculative path, the receive parser, the register file and the MACs keep their full size.
TOP_SESSIONS ?= 2
export VERILOG_TOP_PARAMS = NumSessions $(TOP_SESSIONS)

export NUM_CORES ?= 3
export ABC_CLOCK_PERIOD_IN_PS := $(CLOCK_PERIOD_PS)

# Constraints of the top
export SDC_FILE = $(REPO_ROOT)/syn/constraint.sdc

# Floorplan
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.60
