// Per-channel sequence state registers of the arbiter and their next state.

module hfh_arb_table (
    clk,
    rst_n,
    clear,
    valid_w,
    expect_w,
    slot0_w,
    slot1_w,
    slot2_w,
    cur_w,
    prev_w,
    prev_ok_w,
    phase_w,
    wait_w,
    gap_w,
    start_w,
    count_w,
    lane_w,
    valid_q,
    expect_q,
    slot0_q,
    slot1_q,
    slot2_q,
    cur_q,
    prev_q,
    prev_ok_q,
    phase_q,
    wait_q,
    gap_q,
    start_q,
    count_q,
    lane_q,
    fc_hit,
    fc_bad,
    rec_channel,
    rec_first,
    rec_restore,
    rec_gap,
    rec_start,
    rec_shadowed,
    divert_apply,
    divert_channel,
    divert_value,
    divert_gap,
    divert_first,
    promote_drop,
    lost_drop,
    lost_drop_channel,
    new_commit,
    new_drop,
    kept_channel,
    down_count,
    reset_done,
    reset_channel
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hfh_defs.vh"
  `include "hfh_arb_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Channels kept in state; smaller only for formal runs
  parameter integer CHANNELS = HFH_CHANNELS;

  localparam SLOT_W = 2;
  localparam PKT_W = 8;  // packets of one channel in the lanes

  input wire clk;
  input wire rst_n;
  input wire clear;

  // STATE WITH THE HEADER WRITES APPLIED
  input wire [CHANNELS-1:0] valid_w;
  input wire [CHANNELS*HFH_SEQ_W-1:0] expect_w;
  input wire [CHANNELS*HFH_SESS_W-1:0] slot0_w;
  input wire [CHANNELS*HFH_SESS_W-1:0] slot1_w;
  input wire [CHANNELS*HFH_SESS_W-1:0] slot2_w;
  input wire [CHANNELS*SLOT_W-1:0] cur_w;
  input wire [CHANNELS*SLOT_W-1:0] prev_w;
  input wire [CHANNELS-1:0] prev_ok_w;
  input wire [CHANNELS*HFH_PH_W-1:0] phase_w;
  input wire [CHANNELS*SLOT_W-1:0] wait_w;
  input wire [CHANNELS-1:0] gap_w;
  input wire [CHANNELS-1:0] start_w;
  input wire [CHANNELS*PKT_W-1:0] count_w;
  input wire [CHANNELS*HFH_LANE_W-1:0] lane_w;

  // STORED STATE
  output reg [CHANNELS-1:0] valid_q;
  output reg [CHANNELS*HFH_SEQ_W-1:0] expect_q;
  output reg [CHANNELS*HFH_SESS_W-1:0] slot0_q;
  output reg [CHANNELS*HFH_SESS_W-1:0] slot1_q;
  output reg [CHANNELS*HFH_SESS_W-1:0] slot2_q;
  output reg [CHANNELS*SLOT_W-1:0] cur_q;
  output reg [CHANNELS*SLOT_W-1:0] prev_q;
  output reg [CHANNELS-1:0] prev_ok_q;
  output reg [CHANNELS*HFH_PH_W-1:0] phase_q;
  output reg [CHANNELS*SLOT_W-1:0] wait_q;
  output reg [CHANNELS-1:0] gap_q;
  output reg [CHANNELS-1:0] start_q;  // the next delivered message carries the session flag
  output reg [CHANNELS*PKT_W-1:0] count_q;
  output reg [CHANNELS*HFH_LANE_W-1:0] lane_q;

  // UPDATES OF THIS CYCLE
  input wire [HFH_LINES-1:0] fc_hit;
  input wire [HFH_LINES-1:0] fc_bad;
  input wire [HFH_LINES*HFH_CH_W-1:0] rec_channel;
  input wire [HFH_LINES-1:0] rec_first;
  input wire [HFH_LINES*HFH_SEQ_W-1:0] rec_restore;
  input wire [HFH_LINES-1:0] rec_gap;
  input wire [HFH_LINES-1:0] rec_start;
  input wire [HFH_LINES-1:0] rec_shadowed;  // the winner in record l keeps a shadow
  input wire divert_apply;
  input wire [HFH_CH_W-1:0] divert_channel;
  input wire [HFH_SEQ_W-1:0] divert_value;
  input wire divert_gap;
  input wire divert_first;  // the diversion starts a promotion
  input wire [HFH_LINES-1:0] promote_drop;  // the last tentative shadow of line l's channel failed
  input wire lost_drop;  // the last tentative shadow of a channel was reported lost
  input wire [HFH_CH_W-1:0] lost_drop_channel;
  input wire [HFH_LINES-1:0] new_commit;  // good check of line l's new-session packet
  input wire [HFH_LINES-1:0] new_drop;  // the channel's last open new-session packet failed
  input wire [HFH_LINES*HFH_CH_W-1:0] kept_channel;
  input wire [CHANNELS*3-1:0] down_count;  // packets of channel c finished in the lanes
  input wire reset_done;  // the channel reset clears reset_channel now
  input wire [HFH_CH_W-1:0] reset_channel;

  reg [CHANNELS-1:0] valid_d;
  reg [CHANNELS*HFH_SEQ_W-1:0] expect_d;
  reg [CHANNELS*SLOT_W-1:0] cur_d;
  reg [CHANNELS*SLOT_W-1:0] prev_d;
  reg [CHANNELS-1:0] prev_ok_d;
  reg [CHANNELS*HFH_PH_W-1:0] phase_d;
  reg [CHANNELS-1:0] gap_d;
  reg [CHANNELS-1:0] start_d;
  reg [CHANNELS*PKT_W-1:0] count_d;

  // WRITE ENABLES
  // One decoder per writer gives a one-hot enable over the channels, computed once.
  reg [HFH_LINES*CHANNELS-1:0] fc_we;  // bad frame check of line l restores channel c
  reg [CHANNELS-1:0] divert_we;
  reg [HFH_LINES*CHANNELS-1:0] new_we;  // line l's new-session check concerns channel c
  reg [CHANNELS-1:0] clear_we;
  reg [CHANNELS-1:0] lost_we;

  always @* begin : b_enables
    integer l;
    integer c;

    for (c = 0; c < CHANNELS; c = c + 1) begin
      for (l = 0; l < HFH_LINES; l = l + 1) begin
        fc_we[l*CHANNELS+c] = fc_hit[l] && fc_bad[l] &&
            rec_channel[l*HFH_CH_W+:HFH_CH_W] == c[HFH_CH_W-1:0];
        new_we[l*CHANNELS+c] = kept_channel[l*HFH_CH_W+:HFH_CH_W] == c[HFH_CH_W-1:0];
      end
      divert_we[c] = divert_apply && divert_channel == c[HFH_CH_W-1:0];
      clear_we[c]  = reset_done && reset_channel == c[HFH_CH_W-1:0];
      lost_we[c]   = lost_drop && lost_drop_channel == c[HFH_CH_W-1:0];
    end
  end

  // NEXT STATE
  // Diversions, frame checks and new-session checks of this cycle come after the header
  // writes of the cycle before, as they would if those were written at once.
  reg [HFH_PH_W-1:0] phase_now;

  always @* begin : b_next
    integer l;
    integer c;

    valid_d = valid_w;
    expect_d = expect_w;
    cur_d = cur_w;
    prev_d = prev_w;
    prev_ok_d = prev_ok_w;
    phase_d = phase_w;
    gap_d = gap_w;
    start_d = start_w;
    count_d = count_w;
    phase_now = HFH_PH_NORMAL;

    for (c = 0; c < CHANNELS; c = c + 1) begin
      // DIVERSIONS
      // A diversion is applied only in a cycle without a frame check or header of its
      // channel in stage 1, so it never meets another writer of E.
      // The lane stopped at divert_value, so nothing before it is skipped unless the lane
      // delivered none of the packet and its decision carried the gap flag.
      if (divert_we[c]) begin
        expect_d[c*HFH_SEQ_W+:HFH_SEQ_W] = divert_value;
        gap_d[c] = divert_gap;
        // The lane delivered nothing of a first packet, so its rest is granted as one. A
        // switch that waits or drains keeps its phase, and the session flag waits in start
        // for the channel's next delivered message instead.
        if (divert_first && phase_w[c*HFH_PH_W+:HFH_PH_W] == HFH_PH_NORMAL) begin
          phase_d[c*HFH_PH_W+:HFH_PH_W] = HFH_PH_PROMOTE_ONLY;
        end else if (divert_first) begin
          start_d[c] = 1'b1;
        end
      end

      // FRAME CHECKS
      for (l = 0; l < HFH_LINES; l = l + 1) begin
        if (fc_we[l*CHANNELS+c]) begin
          gap_d[c]   = rec_gap[l];
          start_d[c] = rec_start[l];
          // A first packet with a shadow leaves E where it is, so every shadow is offered
          // at or behind E.
          if (rec_first[l] && rec_shadowed[l]) begin
            gap_d[c] = 1'b0;
            phase_d[c*HFH_PH_W+HFH_PH_PROMOTE] = 1'b1;
          end else if (rec_first[l]) begin
            valid_d[c] = 1'b0;
            phase_d[c*HFH_PH_W+:HFH_PH_W] = HFH_PH_NORMAL;
          end else begin
            expect_d[c*HFH_SEQ_W+:HFH_SEQ_W] = rec_restore[l*HFH_SEQ_W+:HFH_SEQ_W];
          end
        end
      end

      // NEW-SESSION CHECKS
      // Drops are applied before switches, so a good check wins over a failed one.
      phase_now = phase_w[c*HFH_PH_W+:HFH_PH_W];
      for (l = 0; l < HFH_LINES; l = l + 1) begin
        if (new_we[l*CHANNELS+c] && new_drop[l] && phase_now[HFH_STEP_W-1:0] == HFH_STEP_WAIT) begin
          phase_d[c*HFH_PH_W+:HFH_STEP_W] = HFH_STEP_NORMAL;
        end
      end
      for (l = 0; l < HFH_LINES; l = l + 1) begin
        if (new_we[l*CHANNELS+c] && new_commit[l] && phase_now[HFH_STEP_W-1:0] == HFH_STEP_WAIT) begin
          prev_d[c*SLOT_W+:SLOT_W] = cur_w[c*SLOT_W+:SLOT_W];
          cur_d[c*SLOT_W+:SLOT_W] = wait_w[c*SLOT_W+:SLOT_W];
          prev_ok_d[c] = 1'b1;
          phase_d[c*HFH_PH_W+:HFH_STEP_W] = HFH_STEP_DRAIN;
        end
      end

      // END OF A PROMOTION WITHOUT GRANT
      // The channel returns to no state, so a switch that waits or drains under the
      // promotion ends with it.
      for (l = 0; l < HFH_LINES; l = l + 1) begin
        if (new_we[l*CHANNELS+c] && promote_drop[l] && phase_now[HFH_PH_PROMOTE]) begin
          valid_d[c] = 1'b0;
          phase_d[c*HFH_PH_W+:HFH_PH_W] = HFH_PH_NORMAL;
          start_d[c] = 1'b0;
        end
      end
      if (lost_we[c] && phase_now[HFH_PH_PROMOTE]) begin
        valid_d[c] = 1'b0;
        phase_d[c*HFH_PH_W+:HFH_PH_W] = HFH_PH_NORMAL;
        start_d[c] = 1'b0;
      end

      // PACKETS IN THE LANES
      count_d[c*PKT_W+:PKT_W] = count_w[c*PKT_W+:PKT_W] -
          {{(PKT_W - 3) {1'b0}}, down_count[c*3+:3]};

      // CHANNEL RESET
      // The resetting channel's headers are discarded, so no header write meets the clear.
      if (clear_we[c]) begin
        valid_d[c] = 1'b0;
        expect_d[c*HFH_SEQ_W+:HFH_SEQ_W] = {HFH_SEQ_W{1'b0}};
        cur_d[c*SLOT_W+:SLOT_W] = 2'd0;
        prev_d[c*SLOT_W+:SLOT_W] = 2'd0;
        prev_ok_d[c] = 1'b0;
        phase_d[c*HFH_PH_W+:HFH_PH_W] = HFH_PH_NORMAL;
        gap_d[c] = 1'b0;
        start_d[c] = 1'b0;
      end
    end
  end

  // REGISTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= {CHANNELS{1'b0}};
      expect_q <= {(CHANNELS * HFH_SEQ_W) {1'b0}};
      slot0_q <= {(CHANNELS * HFH_SESS_W) {1'b0}};
      slot1_q <= {(CHANNELS * HFH_SESS_W) {1'b0}};
      slot2_q <= {(CHANNELS * HFH_SESS_W) {1'b0}};
      cur_q <= {(CHANNELS * SLOT_W) {1'b0}};
      prev_q <= {(CHANNELS * SLOT_W) {1'b0}};
      prev_ok_q <= {CHANNELS{1'b0}};
      phase_q <= {(CHANNELS * HFH_PH_W) {1'b0}};
      wait_q <= {(CHANNELS * SLOT_W) {1'b0}};
      gap_q <= {CHANNELS{1'b0}};
      start_q <= {CHANNELS{1'b0}};
      count_q <= {(CHANNELS * PKT_W) {1'b0}};
      lane_q <= {(CHANNELS * HFH_LANE_W) {1'b0}};
    end else if (clear) begin
      valid_q <= {CHANNELS{1'b0}};
      expect_q <= {(CHANNELS * HFH_SEQ_W) {1'b0}};
      cur_q <= {(CHANNELS * SLOT_W) {1'b0}};
      prev_q <= {(CHANNELS * SLOT_W) {1'b0}};
      prev_ok_q <= {CHANNELS{1'b0}};
      phase_q <= {(CHANNELS * HFH_PH_W) {1'b0}};
      wait_q <= {(CHANNELS * SLOT_W) {1'b0}};
      gap_q <= {CHANNELS{1'b0}};
      start_q <= {CHANNELS{1'b0}};
      count_q <= {(CHANNELS * PKT_W) {1'b0}};
      lane_q <= {(CHANNELS * HFH_LANE_W) {1'b0}};
    end else begin
      valid_q <= valid_d;
      expect_q <= expect_d;
      slot0_q <= slot0_w;
      slot1_q <= slot1_w;
      slot2_q <= slot2_w;
      cur_q <= cur_d;
      prev_q <= prev_d;
      prev_ok_q <= prev_ok_d;
      phase_q <= phase_d;
      wait_q <= wait_w;
      gap_q <= gap_d;
      start_q <= start_d;
      count_q <= count_d;
      lane_q <= lane_w;
    end
  end

endmodule
