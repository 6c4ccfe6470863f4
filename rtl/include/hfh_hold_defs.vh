// Sizes of the parked runs of the hold unit.

localparam HFH_PARK_RUNS = 16;  // parked runs per channel, beyond the segments
localparam HFH_PARK_W    = 5;   // parked run count, 0 to 16
