# No macros and about 1,300 um^2 of cells, so the core follows the utilization.
export CORE_UTILIZATION  = 40
export CORE_ASPECT_RATIO = 1
export PLACE_DENSITY     = 0.55
