// Sizes, slot states and slot state tests of the gap unit.

// RANGE SLOTS
localparam HFH_GAP_RANGES   = 256;      // 64 channels x 4 slots, index {channel, slot}
localparam HFH_GAP_IDX_W    = 8;
localparam HFH_GAP_ORDER_W  = 16;       // per channel, slot j real before slot i at [j*4+i]
localparam HFH_GAP_FAIL_W   = 2;
localparam [1:0] HFH_GAP_FAIL_SCANS = 2'd2;

// TIMERS
localparam HFH_GAP_TIME_W   = 26;       // deadlines modulo 2^26, timers up to 2^24
localparam HFH_GAP_TRIES_W  = 4;
localparam HFH_GAP_BOUNDS_W = 80;       // {first, count}
localparam HFH_GAP_EVENT_W  = 52;       // {hold due, skew due}
localparam HFH_GAP_TIMER_W  = 56;       // {gap due, phase due, tries}

// SLOT STATES
localparam HFH_GAP_ST_W     = 3;
localparam [2:0] HFH_GAP_ST_FREE         = 3'd0;
localparam [2:0] HFH_GAP_ST_OPEN         = 3'd1;  // tentative
localparam [2:0] HFH_GAP_ST_SKEW         = 3'd2;  // real, skew window running
localparam [2:0] HFH_GAP_ST_FEC          = 3'd3;  // declared, waiting for FEC
localparam [2:0] HFH_GAP_ST_REQ          = 3'd4;  // requested, retry timer running
localparam [2:0] HFH_GAP_ST_REL_TIMEOUT  = 3'd5;
localparam [2:0] HFH_GAP_ST_REL_RETRIES  = 3'd6;
localparam [2:0] HFH_GAP_ST_REL_OVERFLOW = 3'd7;

// SLOT STATE TESTS
function automatic is_real;
  input [HFH_GAP_ST_W-1:0] state;
  begin
    is_real = (state != HFH_GAP_ST_FREE) && (state != HFH_GAP_ST_OPEN);
  end
endfunction

function automatic is_released;
  input [HFH_GAP_ST_W-1:0] state;
  begin
    is_released = (state == HFH_GAP_ST_REL_TIMEOUT) || (state == HFH_GAP_ST_REL_RETRIES) ||
        (state == HFH_GAP_ST_REL_OVERFLOW);
  end
endfunction
