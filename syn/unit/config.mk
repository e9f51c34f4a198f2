# Unit layout on ASAP7

include $(dir $(DESIGN_CONFIG))../common.mk

export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)

# Session count
# The units past about 60,000 cells at 32 sessions are laid out with UNIT_SESSIONS
# sessions. Their per-session tables and banks shrink with it, and every other unit keeps
# the package's 32.
REDUCED_UNITS = yl_tcp_state yl_rtx_banks
ifneq ($(filter $(UNIT),$(REDUCED_UNITS)),)
UNIT_SESSIONS ?= 8
export VERILOG_TOP_PARAMS = NumSessions $(UNIT_SESSIONS)
endif

export NUM_CORES ?= 3
export ABC_CLOCK_PERIOD_IN_PS := $(CLOCK_PERIOD_PS)

# Constraints
export TOP_SDC_FILE = $(REPO_ROOT)/syn/constraint.sdc
export SDC_FILE = $(REPO_ROOT)/syn/unit/unit.sdc

# Floorplan
# A unit whose pins outnumber its cells gets a die sized for its perimeter.
# yl_rtx_timers and yl_spec_hdr keep the 40 % die, which has room for their pins one
# track apart.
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
else ifeq ($(UNIT),yl_spec_arm)
export DIE_AREA = 0 0 140 140
export CORE_AREA = 4 4 136 136
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
else ifeq ($(UNIT),yl_spec_hdr)
export CORE_UTILIZATION = 40
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
else ifeq ($(UNIT),yl_host_regs)
export DIE_AREA = 0 0 180 180
export CORE_AREA = 4 4 176 176
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
else
export CORE_UTILIZATION = 40
endif
