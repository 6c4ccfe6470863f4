// Output scheduler: one beat per cycle, oldest direct lane beat first, then fix and hold.

module hfh_msg_sched (
    clk,
    rst_n,
    clear,
    quiesce,
    now,
    lane_valid,
    lane_data,
    lane_stamp,
    lane_fast,
    lane_fast_data,
    lane_cancel,
    lane_pop,
    lane_fast_pop,
    lane_sent,
    m_tdata,
    m_tkeep,
    m_tlast,
    m_tid,
    m_tuser,
    m_tvalid,
    m_tready,
    msg_idle,
    ev_cancel,
    ev_gap,
    ev_message
);

  `include "hfh_defs.vh"

  localparam BEAT_W = HFH_DATA_W + HFH_KEEP_W + 1;
  localparam HEAD_W = HFH_OUT_USER_W + BEAT_W;
  localparam OUT_W = HFH_LANE_W + HEAD_W;
  localparam DIRECT_LANES = 4;
  localparam STAMP_W = 5;
  localparam [STAMP_W-1:0] AGE_STALE = {STAMP_W{1'b1}};

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire quiesce;
  input wire [STAMP_W-1:0] now;

  input wire [HFH_LANES-1:0] lane_valid;
  input wire [HFH_LANES*HEAD_W-1:0] lane_data;
  input wire [HFH_LANES*(STAMP_W+1)-1:0] lane_stamp;  // {fresh, arrival} per lane
  input wire [HFH_LANES-1:0] lane_fast;  // splitter beat on lane_fast_data, head shows none
  input wire [HFH_LANES*HEAD_W-1:0] lane_fast_data;
  input wire [HFH_LANES-1:0] lane_cancel;  // head entry is a cancel record
  output wire [HFH_LANES-1:0] lane_pop;
  output wire [HFH_LANES-1:0] lane_fast_pop;
  output wire [HFH_LANES-1:0] lane_sent;

  output wire [HFH_DATA_W-1:0] m_tdata;
  output wire [HFH_KEEP_W-1:0] m_tkeep;
  output wire m_tlast;
  output wire [HFH_LANE_W-1:0] m_tid;
  output wire [HFH_OUT_USER_W-1:0] m_tuser;
  output wire m_tvalid;
  input wire m_tready;

  output wire msg_idle;
  output wire ev_cancel;
  output wire ev_gap;
  output wire ev_message;

  reg     [ HFH_LANES-1:0] mid_q;  // lane has sent part of a message
  reg     [ HFH_LANES-1:0] mid_next;
  reg     [           1:0] rr_direct_q;
  reg                      rr_side_q;
  reg                      ev_cancel_q;
  reg                      ev_gap_q;
  reg                      ev_message_q;

  wire    [ HFH_LANES-1:0] eligible;
  reg     [ HFH_LANES-1:0] grant;
  reg     [HFH_LANE_W-1:0] grant_lane;
  reg     [           1:0] cand;
  reg     [           1:0] fast_cand;
  reg     [   STAMP_W-1:0] age                                       [0:DIRECT_LANES-1];
  reg     [   STAMP_W-1:0] best_age;
  reg                      best_found;
  wire                     skid_ready;
  wire                     any_grant;
  reg     [ HFH_LANES-1:0] fast_grant;
  reg     [HFH_LANE_W-1:0] fast_lane;
  reg                      fast_found;
  reg     [    HEAD_W-1:0] fast_data;
  wire                     send;
  wire    [HFH_LANE_W-1:0] send_lane;
  wire    [    HEAD_W-1:0] send_data;
  wire    [     OUT_W-1:0] out_word;
  wire                     handshake;

  integer                  step;
  integer                  turn;
  integer                  lane;
  integer                  pick;
  integer                  slot;

  // ELIGIBILITY
  // While a datapath reset is pending, a lane may send only the rest of a message it has
  // started and cancel records. Every other head beat is popped and discarded, so a cancel
  // record behind unsent messages still leaves before the clear.
  wire [HFH_LANES-1:0] discard;

  assign eligible = lane_valid & (~{HFH_LANES{quiesce}} | mid_q | lane_cancel);
  assign discard  = lane_valid & {HFH_LANES{quiesce}} & ~mid_q & ~lane_cancel;

  // AGES
  // A beat that has waited in the RAM is older than any age the stamps can tell.
  always @* begin
    for (lane = 0; lane < DIRECT_LANES; lane = lane + 1) begin
      if (lane_stamp[lane*(STAMP_W+1)+STAMP_W]) begin
        age[lane] = now - lane_stamp[lane*(STAMP_W+1)+:STAMP_W];
      end else begin
        age[lane] = AGE_STALE;
      end
    end
  end

  // ARBITRATION
  // The direct lane whose head beat arrived first wins, and round robin order breaks ties,
  // so the worst byte latency is kept down when two direct lanes collide.
  always @* begin
    grant      = {HFH_LANES{1'b0}};
    grant_lane = {HFH_LANE_W{1'b0}};
    cand       = 2'd0;
    best_age   = {STAMP_W{1'b0}};
    best_found = 1'b0;
    if (skid_ready) begin
      if (|eligible[DIRECT_LANES-1:0]) begin
        for (step = 1; step <= DIRECT_LANES; step = step + 1) begin
          cand = rr_direct_q + step[1:0];
          if (eligible[{1'b0, cand}] && (!best_found || (age[cand] > best_age))) begin
            grant = {HFH_LANES{1'b0}};
            grant[{1'b0, cand}] = 1'b1;
            grant_lane = {1'b0, cand};
            best_age = age[cand];
            best_found = 1'b1;
          end
        end
      end else if (eligible[HFH_LANE_FIX] && (!eligible[HFH_LANE_HOLD] || rr_side_q)) begin
        grant[HFH_LANE_FIX] = 1'b1;
        grant_lane = HFH_LANE_FIX;
      end else if (eligible[HFH_LANE_HOLD]) begin
        grant[HFH_LANE_HOLD] = 1'b1;
        grant_lane = HFH_LANE_HOLD;
      end
    end
  end

  assign any_grant = |grant;

  // SENT BEAT
  // The head beat is selected before the late cut-through pick, which only chooses between
  // it and an AND-OR of the offered beats.
  assign lane_pop = grant | discard;
  assign lane_fast_pop = fast_grant;
  assign send = any_grant | fast_found;
  assign send_lane = any_grant ? grant_lane : fast_lane;
  assign send_data = any_grant ? lane_data[grant_lane*HEAD_W+:HEAD_W] : fast_data;

  always @* begin
    fast_data = {HEAD_W{1'b0}};
    for (pick = 0; pick < DIRECT_LANES; pick = pick + 1) begin
      fast_data = fast_data | (lane_fast_data[pick*HEAD_W+:HEAD_W] & {HEAD_W{fast_grant[pick]}});
    end
  end

  // MESSAGE STATE AND TURN
  always @* begin
    mid_next = mid_q;
    for (slot = 0; slot < HFH_LANES; slot = slot + 1) begin
      if (grant[slot]) begin
        mid_next[slot] = ~lane_data[slot*HEAD_W+HFH_DATA_W+HFH_KEEP_W];
      end else if (fast_grant[slot]) begin
        mid_next[slot] = ~lane_fast_data[slot*HEAD_W+HFH_DATA_W+HFH_KEEP_W];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mid_q       <= {HFH_LANES{1'b0}};
      rr_direct_q <= 2'd3;
      rr_side_q   <= 1'b1;
    end else if (clear) begin
      mid_q       <= {HFH_LANES{1'b0}};
      rr_direct_q <= 2'd3;
      rr_side_q   <= 1'b1;
    end else begin
      mid_q <= mid_next;
      if (send) begin
        if (send_lane < DIRECT_LANES) begin
          rr_direct_q <= send_lane[1:0];
        end else begin
          rr_side_q <= (send_lane == HFH_LANE_HOLD);
        end
      end
    end
  end

  // OUTPUT
  assign {m_tid, m_tuser, m_tlast, m_tkeep, m_tdata} = out_word;
  assign handshake = m_tvalid & m_tready;

  // CUT-THROUGH
  // When no head beat is sent, a direct lane whose head shows no beat may send the beat its
  // splitter writes in this cycle, which saves the head register cycle. The lane is picked
  // after the splitters decide, by round robin order alone, so the late path is one small
  // priority select and the data select behind it.
  always @* begin
    fast_grant = {HFH_LANES{1'b0}};
    fast_lane  = {HFH_LANE_W{1'b0}};
    fast_found = 1'b0;
    fast_cand  = 2'd0;
    if (skid_ready & ~quiesce & ~any_grant) begin
      for (turn = 1; turn <= DIRECT_LANES; turn = turn + 1) begin
        fast_cand = rr_direct_q + turn[1:0];
        if (lane_fast[{1'b0, fast_cand}] && !fast_found) begin
          fast_grant[{1'b0, fast_cand}] = 1'b1;
          fast_lane = {1'b0, fast_cand};
          fast_found = 1'b1;
        end
      end
    end
  end

  // OUTPUT REGISTER
  // Output word and skid word, as in hfh_skid. The word registers load on the register
  // state alone and not on the send, because the cut-through pick comes late in the cycle.
  // A word loaded without a send is never shown.
  reg              out_valid_q;
  reg              skid_valid_q;
  reg              ready_q;
  reg  [OUT_W-1:0] out_word_q;
  reg  [OUT_W-1:0] skid_word_q;
  reg              skid_valid_next;
  wire             accept;
  wire             out_free;
  wire [OUT_W-1:0] send_word;

  assign accept    = send & ready_q;
  assign out_free  = m_tready | ~out_valid_q;
  assign send_word = {send_lane, send_data};

  always @* begin
    skid_valid_next = skid_valid_q;
    if (out_free) begin
      skid_valid_next = 1'b0;
    end else if (accept) begin
      skid_valid_next = 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
      ready_q      <= 1'b0;
    end else if (clear) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
      ready_q      <= 1'b0;
    end else begin
      if (out_free) begin
        out_valid_q <= skid_valid_q | accept;
      end
      skid_valid_q <= skid_valid_next;
      ready_q      <= ~skid_valid_next;
    end
  end

  always @(posedge clk) begin
    if (out_free) begin
      out_word_q <= skid_valid_q ? skid_word_q : send_word;
    end else if (!skid_valid_q) begin
      skid_word_q <= send_word;
    end
  end

  assign skid_ready = ready_q;
  assign m_tvalid   = out_valid_q;
  assign out_word   = out_word_q;

  genvar g;
  generate
    for (g = 0; g < HFH_LANES; g = g + 1) begin : g_sent
      assign lane_sent[g] = handshake & (m_tid == g);
    end
  endgenerate

  // EVENTS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_cancel_q  <= 1'b0;
      ev_gap_q     <= 1'b0;
      ev_message_q <= 1'b0;
    end else if (clear) begin
      ev_cancel_q  <= 1'b0;
      ev_gap_q     <= 1'b0;
      ev_message_q <= 1'b0;
    end else begin
      ev_cancel_q  <= handshake & m_tlast & m_tuser[HFH_OU_CANCEL];
      ev_gap_q     <= handshake & m_tlast & ~m_tuser[HFH_OU_CANCEL] & m_tuser[HFH_OU_GAP];
      ev_message_q <= handshake & m_tlast & ~m_tuser[HFH_OU_CANCEL];
    end
  end

  assign ev_cancel = ev_cancel_q;
  assign ev_gap = ev_gap_q;
  assign ev_message = ev_message_q;
  assign msg_idle = ~m_tvalid & ~(|mid_q);

  wire unused_sched = (^lane_fast[HFH_LANES-1:DIRECT_LANES]) ^
      (^lane_fast_data[HFH_LANES*HEAD_W-1:DIRECT_LANES*HEAD_W]);

endmodule
