# Session state unit alone on ASAP7

export DESIGN_NAME = yl_tcp_state
export DESIGN_NICKNAME = yl_tcp_state
UNIT_FILES = yl_pkg.sv yl_tcp_pkg.sv yl_tcp_check.sv yl_tcp_event.sv yl_tcp_state.sv

# The per-session status and request ports come to about 14,000 pins, so the
# die is sized for its perimeter rather than for the cells.
export CORE_UTILIZATION = 10
export PLACE_DENSITY = 0.60

include $(dir $(DESIGN_CONFIG))/common.mk
