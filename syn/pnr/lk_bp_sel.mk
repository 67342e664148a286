# Pins two tracks apart: at the default spacing the vias of neighbouring input pins
# on the die edge break the V3 and V4 cut-spacing rule
export PLACE_PINS_ARGS = -min_distance 2 -min_distance_in_tracks
