# Receive parser alone on ASAP7

export DESIGN_NAME = yl_rx_parse
export DESIGN_NICKNAME = yl_rx_parse
UNIT_FILES = yl_pkg.sv yl_rx_match.sv yl_rx_options.sv yl_rx_parse.sv

# The session tuples make about 7,300 pins, which set the die size of the unit alone.
# Pins go one track apart so that the die stays near the size of the logic.
export DIE_AREA = 0 0 120 120
export CORE_AREA = 4 4 116 116
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
export PLACE_DENSITY = 0.60

include $(dir $(DESIGN_CONFIG))/common.mk
