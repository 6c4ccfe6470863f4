// Sizes of the parked runs of the hold unit.

localparam HFH_PARK_RUNS = 60;  // parked runs per channel, beyond the segments
localparam HFH_PARK_W    = 6;   // parked run count, 0 to 60
