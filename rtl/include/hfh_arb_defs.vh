// Session phase of an arbiter channel.

// The promotion bit sits above the switch step, so a switch can wait or drain while a
// promotion waits for its grant.
localparam HFH_PH_W       = 3;
localparam HFH_STEP_W     = 2;  // switch step, the low bits of the phase
localparam HFH_PH_PROMOTE = 2;  // phase bit: a held packet becomes the first packet

localparam [HFH_STEP_W-1:0] HFH_STEP_NORMAL = 2'd0;
localparam [HFH_STEP_W-1:0] HFH_STEP_WAIT   = 2'd1;  // a new session is held in the spare slot
localparam [HFH_STEP_W-1:0] HFH_STEP_DRAIN  = 2'd2;  // switched, E still counts the old session

localparam [HFH_PH_W-1:0] HFH_PH_NORMAL       = 3'd0;
localparam [HFH_PH_W-1:0] HFH_PH_PROMOTE_ONLY = 3'd4;  // a promotion with no switch
