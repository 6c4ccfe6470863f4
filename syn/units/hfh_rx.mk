# The radio line's receiver, the largest of the four.
export VERILOG_TOP_PARAMS = LINE 2 RADIO 1

# About 4,400 pins, most of them the channel table and profiles from hfh_csr. At two M4 or
# M5 tracks a pin they need about 420 um of edge, so the die is sized by its pins.
export DIE_AREA          = 0 0 130 130
export CORE_AREA         = 1 1 129 129
# The die is given, so the utilization of syn/config.mk is cleared for the floorplan.
export CORE_UTILIZATION  =
export PLACE_DENSITY     = 0.55
