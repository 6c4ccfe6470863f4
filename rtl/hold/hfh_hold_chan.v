// Hold channel segments: placement, range tracking and release requests per channel.

module hfh_hold_chan (
    clk,
    rst_n,
    clear,
    place_valid,
    place_ready,
    place_handle,
    place_channel,
    place_first,
    place_index,
    place_end,
    place_top,
    place_failed,
    place_report,
    wake_in,
    drain,
    chan_clear_valid,
    chan_clear_channel,
    gap_rel_valid,
    gap_rel_ready,
    gap_rel_channel,
    gap_rel_slot,
    exp_channel,
    exp_value,
    slot_valid,
    slot_channel,
    slot_first,
    slot_top,
    slot_offer_set,
    link_we,
    link_addr,
    link_data,
    head_valid,
    head_handle,
    head_first,
    rel_want,
    rel_end,
    lock,
    pop_valid,
    pop_channel,
    pop_next,
    pop_end,
    pop_keep_offer,
    rel_done_valid,
    rel_done_channel,
    offer_want,
    offer_hold_valid,
    offer_hold_channel,
    walk_valid,
    walk_ready,
    walk_mask,
    walk_head,
    walk_tail,
    busy,
    placing,
    seg_any,
    entry_valid,
    entry_channel,
    free_valid,
    free_ready,
    free_handle,
    rng_valid,
    rng_kind,
    rng_channel,
    rng_slot,
    rng_first,
    rng_end,
    rng_force_valid,
    rng_force_channel,
    rng_force_keep,
    overflow_event,
    lost_event,
    released_event,
    shadow_lost_valid,
    shadow_lost_handle,
    shadow_lost_channel,
    shadow_lost_wait
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hfh_defs.vh"
  `include "hfh_hold_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Channels kept in state; smaller only for formal runs
  parameter integer CHANNELS = HFH_CHANNELS;

  localparam S = HFH_SOURCES;
  localparam H_W = HFH_HANDLE_W;
  localparam K = HFH_SEGMENTS;
  localparam K_W = HFH_SEG_W;
  localparam OP_W = 2;
  localparam [OP_W-1:0] OP_WAKE = 2'd0;
  localparam [OP_W-1:0] OP_PLACE = 2'd1;
  localparam [OP_W-1:0] OP_CLEAR = 2'd2;

  input wire clk;
  input wire rst_n;
  input wire clear;

  // PLACEMENTS
  input wire place_valid;
  output wire place_ready;
  input wire [H_W-1:0] place_handle;
  input wire [HFH_CH_W-1:0] place_channel;
  input wire [HFH_SEQ_W-1:0] place_first;  // s of the packet
  input wire [HFH_CNT_W-1:0] place_index;  // first message not yet delivered
  input wire [HFH_SEQ_W-1:0] place_end;
  input wire [2:0] place_top;
  input wire place_failed;  // the store could not keep it
  input wire place_report;  // a shadow not yet reported lost

  // EVENTS THAT MOVE A CHANNEL
  input wire [CHANNELS-1:0] wake_in;
  input wire [CHANNELS-1:0] drain;  // release every range, the session has switched
  input wire chan_clear_valid;
  input wire [HFH_CH_W-1:0] chan_clear_channel;
  input wire gap_rel_valid;
  output wire gap_rel_ready;
  input wire [HFH_CH_W-1:0] gap_rel_channel;
  input wire [K_W-1:0] gap_rel_slot;

  // E READ PORT
  output wire [HFH_CH_W-1:0] exp_channel;
  input wire [HFH_SEQ_W-1:0] exp_value;

  // SOURCE REGISTERS
  input wire [S-1:0] slot_valid;
  input wire [S*HFH_CH_W-1:0] slot_channel;
  input wire [S*HFH_SEQ_W-1:0] slot_first;
  input wire [S*3-1:0] slot_top;
  output reg [S-1:0] slot_offer_set;

  // LINK WRITES
  output wire link_we;
  output wire [H_W-1:0] link_addr;
  output wire [H_W-1:0] link_data;

  // HEADS FOR THE OFFER ENGINE
  output wire [CHANNELS-1:0] head_valid;
  output wire [CHANNELS*H_W-1:0] head_handle;
  output wire [CHANNELS*HFH_SEQ_W-1:0] head_first;
  output wire [CHANNELS-1:0] rel_want;  // head range is real and its release is asked
  output wire [CHANNELS*HFH_SEQ_W-1:0] rel_end;
  output wire [CHANNELS-1:0] offer_want;  // head segment has no range before it
  input wire [CHANNELS-1:0] lock;  // channel has a candidate in flight
  input wire pop_valid;
  input wire [HFH_CH_W-1:0] pop_channel;
  input wire [H_W-1:0] pop_next;
  input wire [HFH_SEQ_W-1:0] pop_end;
  input wire pop_keep_offer;
  input wire rel_done_valid;  // head range released
  input wire [HFH_CH_W-1:0] rel_done_channel;
  input wire offer_hold_valid;  // arbiter answered not now
  input wire [HFH_CH_W-1:0] offer_hold_channel;

  // FREES
  output reg walk_valid;
  input wire walk_ready;
  output reg [K-1:0] walk_mask;
  output reg [K*H_W-1:0] walk_head;
  output reg [K*H_W-1:0] walk_tail;
  output wire [CHANNELS-1:0] busy;
  output reg [CHANNELS-1:0] placing;  // a placement is in the pipeline
  output wire [CHANNELS-1:0] seg_any;
  output wire entry_valid;
  output wire [HFH_CH_W-1:0] entry_channel;
  output wire free_valid;
  input wire free_ready;
  output wire [H_W-1:0] free_handle;

  // RANGES
  output wire rng_valid;
  output wire [HFH_RNG_W-1:0] rng_kind;
  output wire [HFH_CH_W-1:0] rng_channel;
  output wire [K_W-1:0] rng_slot;
  output wire [HFH_SEQ_W-1:0] rng_first;
  output wire [HFH_SEQ_W-1:0] rng_end;
  output wire rng_force_valid;
  output wire [HFH_CH_W-1:0] rng_force_channel;
  output wire rng_force_keep;  // a fifth segment: spare a range that waits for FEC
  output wire overflow_event;
  output wire lost_event;  // a packet dropped for a fifth segment, HOLD_DROP
  output reg released_event;
  output wire shadow_lost_valid;  // a shadow dropped for a store failure
  output wire [H_W-1:0] shadow_lost_handle;
  output wire [HFH_CH_W-1:0] shadow_lost_channel;
  input wire shadow_lost_wait;  // the previous report has not gone out

  // CHANNEL PIPELINE STATE
  wire [CHANNELS-1:0] segs_any;
  reg [CHANNELS-1:0] wake_q;
  reg [CHANNELS-1:0] busy_q;  // an operation is in the pipeline

  // COMPARE AT THE WIDTH
  function ge_at;
    input [HFH_SEQ_W-1:0] a;
    input [HFH_SEQ_W-1:0] b;
    input [2:0] top;
    reg [HFH_SEQ_W-1:0] diff;
    begin
      diff  = a - b;
      ge_at = ~diff[{top, 3'b111}];
    end
  endfunction

  // A quarter or more ahead, and less than half
  function far_at;
    input [HFH_SEQ_W-1:0] a;
    input [HFH_SEQ_W-1:0] b;
    input [2:0] top;
    reg [HFH_SEQ_W-1:0] diff;
    begin
      diff   = a - b;
      far_at = ~diff[{top, 3'b111}] & diff[{top, 3'b110}];
    end
  endfunction

  function [HFH_SEQ_W-1:0] mask_of;
    input [2:0] top;
    begin
      mask_of = {HFH_SEQ_W{1'b1}} >> {3'd7 - top, 3'b000};
    end
  endfunction

  reg clear_pending_q;
  reg [HFH_CH_W-1:0] clear_channel_q;

  // OPERATION PICK
  // A channel reset goes first, then a placement, then the lowest woken channel. A channel
  // with an operation in the pipeline or a candidate in flight is not picked again.
  reg [CHANNELS-1:0] wake_ready;
  reg [HFH_CH_W-1:0] wake_pick;
  reg wake_any;
  wire stall;
  reg [HFH_CH_W-1:0] c0_channel_d;
  reg [OP_W-1:0] c0_op_d;
  reg c0_valid_d;
  reg c0_park_d;  // the placement is the parked packet's

  // PARKED PACKETS
  // Packets beyond the highest segment wait apart in up to 60 sorted runs per channel. The
  // first run is placed again after any other operation of its channel, a pop, or a run
  // that found room. The runs sit in one RAM row per channel that stage 1 reads beside the
  // bounds row, and their count in flops. The channel of the next placement of a run is
  // picked a cycle ahead from flops only.
  localparam P = HFH_PARK_RUNS;
  localparam P_W = HFH_PARK_W;
  localparam RUN_W = 2 * HFH_SEQ_W + 2 * H_W;
  localparam PARK_W = P * RUN_W + 3;
  localparam [P_W-1:0] P_FULL = P;
  reg [CHANNELS-1:0] park_valid_q;
  reg [CHANNELS-1:0] park_retry_q;
  reg [CHANNELS*P_W-1:0] park_count_q;
  reg park_next_q;  // park_channel_q is picked for a placement
  reg [HFH_CH_W-1:0] park_channel_q;
  wire [PARK_W-1:0] park_rdata;
  wire [P*RUN_W-1:0] park_runs = park_rdata[P*RUN_W-1:0];
  wire [HFH_SEQ_W-1:0] park_first = park_rdata[RUN_W-1-:HFH_SEQ_W];
  wire [HFH_SEQ_W-1:0] park_end = park_rdata[2*H_W+:HFH_SEQ_W];
  wire [H_W-1:0] park_head = park_rdata[H_W+:H_W];
  wire [H_W-1:0] park_tail = park_rdata[0+:H_W];
  wire [2:0] park_top = park_rdata[PARK_W-1-:3];
  wire park_ready = park_next_q && park_valid_q[park_channel_q] && !busy_q[park_channel_q] &&
      !lock[park_channel_q];
  reg [CHANNELS-1:0] park_ask;
  reg [HFH_CH_W-1:0] park_pick;
  reg park_any;

  always @* begin : b_park_pick
    integer c;

    park_ask  = park_valid_q & park_retry_q & ~busy_q & ~lock;
    park_pick = {HFH_CH_W{1'b0}};
    park_any  = 1'b0;
    for (c = CHANNELS - 1; c >= 0; c = c - 1) begin
      if (park_ask[c]) begin
        park_pick = c[HFH_CH_W-1:0];
        park_any  = 1'b1;
      end
    end
  end

  wire park_take = !park_next_q && park_any;

  always @* begin : b_pick
    integer c;

    wake_ready = (wake_q | wake_in) & ~busy_q & ~lock;
    wake_pick  = {HFH_CH_W{1'b0}};
    wake_any   = 1'b0;
    for (c = CHANNELS - 1; c >= 0; c = c - 1) begin
      if (wake_ready[c]) begin
        wake_pick = c[HFH_CH_W-1:0];
        wake_any  = 1'b1;
      end
    end
    c0_valid_d = 1'b0;
    c0_op_d = OP_WAKE;
    c0_channel_d = wake_pick;
    c0_park_d = 1'b0;
    if (clear_pending_q && !busy_q[clear_channel_q] && !lock[clear_channel_q]) begin
      c0_valid_d = 1'b1;
      c0_op_d = OP_CLEAR;
      c0_channel_d = clear_channel_q;
    end else if (place_valid && !busy_q[place_channel] && !lock[place_channel]) begin
      c0_valid_d = 1'b1;
      c0_op_d = OP_PLACE;
      c0_channel_d = place_channel;
    end else if (park_ready) begin
      c0_valid_d = 1'b1;
      c0_op_d = OP_PLACE;
      c0_channel_d = park_channel_q;
      c0_park_d = 1'b1;
    end else if (wake_any) begin
      c0_valid_d = 1'b1;
    end
  end

  wire c0_fire = c0_valid_d && !stall;

  assign place_ready = !stall && !(clear_pending_q && !busy_q[clear_channel_q] &&
      !lock[clear_channel_q]) && !busy_q[place_channel] && !lock[place_channel];
  assign gap_rel_ready = 1'b1;
  assign busy = busy_q;
  assign entry_valid = c0_fire;
  assign entry_channel = c0_channel_d;

  // STAGE 1: OPERATION AND E READ
  reg c1_valid_q;
  reg [OP_W-1:0] c1_op_q;
  reg [HFH_CH_W-1:0] c1_channel_q;
  reg [H_W-1:0] c1_handle_q;
  reg [HFH_SEQ_W-1:0] c1_first_q;
  reg [HFH_SEQ_W-1:0] c1_end_q;
  reg [2:0] c1_top_q;
  reg c1_failed_q;
  reg c1_report_q;
  reg c1_park_q;
  reg [H_W-1:0] c1_tail_q;

  assign exp_channel = c1_channel_q;

  // STAGE 2: COMPARES
  reg c2_valid_q;
  reg [OP_W-1:0] c2_op_q;
  reg [HFH_CH_W-1:0] c2_channel_q;
  reg [H_W-1:0] c2_handle_q;
  reg [HFH_SEQ_W-1:0] c2_first_q;
  reg [HFH_SEQ_W-1:0] c2_end_q;
  reg c2_fresh_q;  // first cycle in stage 2, E is on the read port
  reg [HFH_SEQ_W-1:0] c2_expect_q;
  reg [2:0] c2_top_q;
  reg c2_failed_q;
  reg c2_report_q;
  reg c2_park_q;
  reg [H_W-1:0] c2_tail_q;
  // A parked run takes its bounds from the RAM read in stage 1.
  wire [HFH_SEQ_W-1:0] c2_first = c2_park_q ? park_first : c2_first_q;
  wire [HFH_SEQ_W-1:0] c2_end = c2_park_q ? park_end : c2_end_q;
  wire [2:0] c2_top = c2_park_q ? park_top : c2_top_q;
  wire [H_W-1:0] c2_handle = c2_park_q ? park_head : c2_handle_q;
  wire [H_W-1:0] c2_tail = c2_park_q ? park_tail : c2_tail_q;
  wire [HFH_SEQ_W-1:0] expect_now = c2_fresh_q ? exp_value : c2_expect_q;
  wire [HFH_SEQ_W-1:0] expect_masked = expect_now & mask_of(c2_top);

  // STAGE 3: DECISION
  reg c3_valid_q;
  reg [OP_W-1:0] c3_op_q;
  reg [HFH_CH_W-1:0] c3_channel_q;
  reg [H_W-1:0] c3_handle_q;
  reg [HFH_SEQ_W-1:0] c3_first_q;
  reg [HFH_SEQ_W-1:0] c3_end_q;
  reg [HFH_SEQ_W-1:0] c3_expect_q;
  reg [2:0] c3_top_q;
  reg c3_failed_q;
  reg c3_report_q;
  reg c3_park_q;
  reg [H_W-1:0] c3_tail_q;
  reg c3_reach_first_q;  // reaches the channel's first parked run
  reg c3_parked_q;  // the channel has a parked run
  reg [P_W-1:0] c3_park_count_q;
  reg c3_walk_may_q;  // a channel reset, or a shadow beside a full parked table
  reg [P*RUN_W-1:0] c3_runs_q;
  reg [P-1:0] c3_run_s_ge_first_q;  // compares with every parked run
  reg [P-1:0] c3_run_end_ge_s_q;
  reg [P-1:0] c3_run_e_ge_first_q;
  reg [P-1:0] c3_run_end_ge_e_q;
  reg [K-1:0] c3_s_ge_first_q;  // s at or after the segment's first
  reg [K-1:0] c3_end_ge_s_q;  // s at or before the segment's end
  reg [K-1:0] c3_e_ge_first_q;
  reg [K-1:0] c3_end_ge_e_q;
  reg [K-1:0] c3_exp_ge_first_q;  // no range before the segment
  reg [K-1:0] c3_exp_ge_end_q;
  reg c3_exp_ge_s_q;
  reg c3_exp_ge_e_q;
  reg c3_far_q;  // placed end a quarter of the sequence space or more beyond E
  reg [S-1:0] c3_slot_set_q;

  // Segment fields of the stage 2 channel.
  wire [K*HFH_SEQ_W-1:0] c2_seg_first;
  wire [K*HFH_SEQ_W-1:0] c2_seg_end;
  wire [2:0] top_value;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c1_valid_q <= 1'b0;
      c2_valid_q <= 1'b0;
      c3_valid_q <= 1'b0;
      c2_fresh_q <= 1'b0;
    end else if (clear) begin
      c1_valid_q <= 1'b0;
      c2_valid_q <= 1'b0;
      c3_valid_q <= 1'b0;
      c2_fresh_q <= 1'b0;
    end else begin
      c2_fresh_q <= !stall;
      if (!stall) begin
        c1_valid_q <= c0_fire;
        c2_valid_q <= c1_valid_q;
        c3_valid_q <= c2_valid_q;
      end
    end
  end

  // The read port follows stage 1, so E is kept while stage 2 waits.
  always @(posedge clk) begin
    if (c2_fresh_q) begin
      c2_expect_q <= exp_value;
    end
  end

  always @(posedge clk) begin : b_pipe
    integer k;
    integer g;

    if (!stall) begin
      c1_op_q <= c0_op_d;
      c1_channel_q <= c0_channel_d;
      c1_handle_q <= place_handle;
      c1_tail_q <= place_handle;
      c1_first_q <= (place_first + {{(HFH_SEQ_W - HFH_CNT_W) {1'b0}}, place_index}) & mask_of(
          place_top
      );
      c1_end_q <= place_end;
      c1_top_q <= (c0_op_d == OP_PLACE) ? place_top : top_value;
      c1_failed_q <= place_failed && !c0_park_d;
      c1_report_q <= place_report && !c0_park_d && c0_op_d == OP_PLACE;
      c1_park_q <= c0_park_d;

      c2_op_q <= c1_op_q;
      c2_channel_q <= c1_channel_q;
      c2_handle_q <= c1_handle_q;
      c2_first_q <= c1_first_q;
      c2_end_q <= c1_end_q;
      c2_top_q <= c1_top_q;
      c2_failed_q <= c1_failed_q;
      c2_report_q <= c1_report_q;
      c2_park_q <= c1_park_q;
      c2_tail_q <= c1_tail_q;

      c3_op_q <= c2_op_q;
      c3_channel_q <= c2_channel_q;
      c3_handle_q <= c2_handle;
      c3_first_q <= c2_first;
      c3_end_q <= c2_end;
      c3_expect_q <= expect_masked;
      c3_top_q <= c2_top;
      c3_failed_q <= c2_failed_q;
      c3_report_q <= c2_report_q;
      c3_park_q <= c2_park_q;
      c3_tail_q <= c2_tail;
      c3_reach_first_q <= ge_at(c2_end_q, park_first, c2_top);
      c3_parked_q <= park_valid_q[c2_channel_q];
      c3_park_count_q <= park_count_q[c2_channel_q*P_W+:P_W];
      c3_walk_may_q <= c2_op_q == OP_CLEAR || (c2_op_q == OP_PLACE && c2_report_q &&
          park_count_q[c2_channel_q*P_W+:P_W] == P_FULL);
      c3_runs_q <= park_runs;
      for (k = 0; k < P; k = k + 1) begin
        c3_run_s_ge_first_q[k] <= ge_at(c2_first_q, park_runs[k*RUN_W+2*H_W+HFH_SEQ_W+:HFH_SEQ_W],
                                        c2_top);
        c3_run_end_ge_s_q[k] <= ge_at(park_runs[k*RUN_W+2*H_W+:HFH_SEQ_W], c2_first_q, c2_top);
        c3_run_e_ge_first_q[k] <= ge_at(c2_end_q, park_runs[k*RUN_W+2*H_W+HFH_SEQ_W+:HFH_SEQ_W],
                                        c2_top);
        c3_run_end_ge_e_q[k] <= ge_at(park_runs[k*RUN_W+2*H_W+:HFH_SEQ_W], c2_end_q, c2_top);
      end
      for (k = 0; k < K; k = k + 1) begin
        c3_s_ge_first_q[k] <= ge_at(c2_first, c2_seg_first[k*HFH_SEQ_W+:HFH_SEQ_W], c2_top);
        c3_end_ge_s_q[k] <= ge_at(c2_seg_end[k*HFH_SEQ_W+:HFH_SEQ_W], c2_first, c2_top);
        c3_e_ge_first_q[k] <= ge_at(c2_end, c2_seg_first[k*HFH_SEQ_W+:HFH_SEQ_W], c2_top);
        c3_end_ge_e_q[k] <= ge_at(c2_seg_end[k*HFH_SEQ_W+:HFH_SEQ_W], c2_end, c2_top);
        c3_exp_ge_first_q[k] <= ge_at(
            expect_masked, c2_seg_first[k*HFH_SEQ_W+:HFH_SEQ_W], c2_top
        );
        c3_exp_ge_end_q[k] <= ge_at(expect_masked, c2_seg_end[k*HFH_SEQ_W+:HFH_SEQ_W], c2_top);
      end
      c3_exp_ge_s_q <= ge_at(expect_masked, c2_first, c2_top);
      c3_exp_ge_e_q <= ge_at(expect_masked, c2_end, c2_top);
      c3_far_q <= c2_op_q == OP_PLACE && !c2_park_q && far_at(c2_end, expect_masked, c2_top);
      for (g = 0; g < S; g = g + 1) begin
        c3_slot_set_q[g] <= c2_op_q == OP_WAKE && slot_valid[g] &&
            slot_channel[g*HFH_CH_W+:HFH_CH_W] == c2_channel_q &&
            ge_at(
            expect_now & mask_of(
                slot_top[g*3+:3]
            ),
            slot_first[g*HFH_SEQ_W+:HFH_SEQ_W],
            slot_top[g*3+:3]
        );
      end
    end
  end

  // STAGE 3: SEGMENT UPDATE
  // The update is worked out on a copy of the channel's segments and written back at the
  // end of the cycle. Range events are collected and sent one per cycle afterwards.
  wire [K-1:0] v;
  wire [K*HFH_SEQ_W-1:0] first;
  wire [K*HFH_SEQ_W-1:0] last;
  wire [K*H_W-1:0] head;
  wire [K*H_W-1:0] tail;
  wire [K*K_W-1:0] rank;
  wire [K-1:0] opened;
  wire [K-1:0] asked;
  wire c3_drop;
  wire c3_force;
  wire c3_evict_hole;
  wire c3_keep;
  wire c3_lost;
  wire c3_table;
  wire c3_force_ok;
  wire [P_W-1:0] c3_park_count = c3_park_count_q;
  wire [H_W-1:0] chain_head;
  wire [H_W-1:0] chain_tail;
  wire [P*RUN_W-1:0] park_new_runs;
  wire [P_W-1:0] park_new_count;
  wire park_write;
  wire park_drop;
  wire park_lost;
  wire park_hole;
  wire park_link;
  wire [H_W-1:0] park_link_addr;
  wire [H_W-1:0] park_link_data;
  wire park_link_next;
  wire [H_W-1:0] park_link_next_addr;
  wire [H_W-1:0] park_link_next_data;
  wire c3_link;
  wire [H_W-1:0] c3_link_addr;
  wire [H_W-1:0] c3_link_data;
  wire [K-2:0] c3_more;  // link writes after the first, in order
  wire [(K-1)*H_W-1:0] c3_more_addr;
  wire [(K-1)*H_W-1:0] c3_more_data;
  wire c3_walk;
  wire [K-1:0] walk_snapshot;
  wire [K*H_W-1:0] walk_heads;
  wire [K*H_W-1:0] walk_tails;
  wire c3_evict;
  wire [H_W-1:0] evict_head;
  wire [H_W-1:0] evict_tail;
  wire [HFH_SEQ_W-1:0] evict_first;
  wire [HFH_SEQ_W-1:0] evict_last;
  wire [K-1:0] ev_close;
  wire [K-1:0] ev_open;
  wire [K-1:0] ev_update;
  wire [K*HFH_SEQ_W-1:0] ev_lower;
  wire c3_offer;
  wire c3_rel;
  wire [H_W-1:0] c3_head;
  wire [HFH_SEQ_W-1:0] c3_head_first;
  wire c3_head_valid;
  wire [K-1:0] c3_seg_valid;
  wire [K*HFH_SEQ_W-1:0] c3_seg_first;
  wire [K*HFH_SEQ_W-1:0] c3_seg_end;
  wire [K*H_W-1:0] c3_seg_head;
  wire [K*H_W-1:0] c3_seg_tail;
  wire [K*K_W-1:0] c3_seg_rank;
  wire [K-1:0] c3_seg_open;
  wire [K-1:0] c3_seg_ask;

  hfh_hold_update u_update (
      .op             (c3_op_q),
      .pkt_handle     (c3_handle_q),
      .pkt_tail       (c3_tail_q),
      .pkt_first      (c3_first_q),
      .pkt_end        (c3_end_q),
      .expect_seq     (c3_expect_q),
      .failed         (c3_failed_q),
      .shadow         (c3_report_q),
      .parked         (c3_parked_q),
      .full           (c3_park_count == P_FULL),
      .reach_first    (c3_reach_first_q),
      .replace        (c3_park_q),
      .park_head      (chain_head),
      .park_tail      (chain_tail),
      .drain_now      (drain[c3_channel_q]),
      .s_ge_first     (c3_s_ge_first_q),
      .end_ge_s       (c3_end_ge_s_q),
      .e_ge_first     (c3_e_ge_first_q),
      .end_ge_e       (c3_end_ge_e_q),
      .exp_ge_first_in(c3_exp_ge_first_q),
      .exp_ge_end_in  (c3_exp_ge_end_q),
      .exp_ge_s       (c3_exp_ge_s_q),
      .exp_ge_e       (c3_exp_ge_e_q),
      .in_valid       (c3_seg_valid),
      .in_first       (c3_seg_first),
      .in_last        (c3_seg_end),
      .in_head        (c3_seg_head),
      .in_tail        (c3_seg_tail),
      .in_rank        (c3_seg_rank),
      .in_opened      (c3_seg_open),
      .in_asked       (c3_seg_ask),
      .v              (v),
      .first          (first),
      .last           (last),
      .head           (head),
      .tail           (tail),
      .rank           (rank),
      .opened         (opened),
      .asked          (asked),
      .ev_close       (ev_close),
      .ev_open        (ev_open),
      .ev_update      (ev_update),
      .ev_lower       (ev_lower),
      .drop           (c3_drop),
      .forced         (c3_force),
      .park           (c3_evict_hole),
      .keep           (c3_keep),
      .lost           (c3_lost),
      .to_park        (c3_table),
      .force_ok       (c3_force_ok),
      .link           (c3_link),
      .link_addr      (c3_link_addr),
      .link_data      (c3_link_data),
      .more           (c3_more),
      .more_addr      (c3_more_addr),
      .more_data      (c3_more_data),
      .walk           (c3_walk),
      .walk_snapshot  (walk_snapshot),
      .walk_head      (walk_heads),
      .walk_tail      (walk_tails),
      .evict          (c3_evict),
      .evict_head     (evict_head),
      .evict_tail     (evict_tail),
      .evict_first    (evict_first),
      .evict_last     (evict_last),
      .offer          (c3_offer),
      .rel            (c3_rel),
      .front_handle   (c3_head),
      .front_first    (c3_head_first),
      .front_valid    (c3_head_valid)
  );

  // PARKED RUNS OF THE CHANNEL
  wire c3_park_place = c3_op_q == OP_PLACE && c3_table;
  wire c3_park_remove = c3_op_q == OP_PLACE && c3_park_q && !c3_keep;

  hfh_hold_parked u_parked (
      .place         (c3_park_place),
      .evict         (c3_evict),
      .remove        (c3_park_remove),
      .pkt_handle    (c3_handle_q),
      .pkt_tail      (c3_tail_q),
      .pkt_first     (c3_first_q),
      .pkt_end       (c3_end_q),
      .evict_head    (evict_head),
      .evict_tail    (evict_tail),
      .evict_first   (evict_first),
      .evict_last    (evict_last),
      .count         (c3_park_count),
      .row           (c3_runs_q),
      .s_ge_first    (c3_run_s_ge_first_q),
      .end_ge_s      (c3_run_end_ge_s_q),
      .e_ge_first    (c3_run_e_ge_first_q),
      .end_ge_e      (c3_run_end_ge_e_q),
      .new_row       (park_new_runs),
      .new_count     (park_new_count),
      .write         (park_write),
      .drop          (park_drop),
      .lost          (park_lost),
      .new_hole      (park_hole),
      .link          (park_link),
      .link_addr     (park_link_addr),
      .link_data     (park_link_data),
      .link_next     (park_link_next),
      .link_next_addr(park_link_next_addr),
      .link_next_data(park_link_next_data),
      .chain_head    (chain_head),
      .chain_tail    (chain_tail)
  );

  // A new parked hole asks for the head range, as an evicted segment does.
  wire c3_park = c3_evict_hole || (park_hole && c3_force_ok);
  wire c3_events_link = c3_link || park_link;
  wire [H_W-1:0] c3_events_link_addr = park_link ? park_link_addr : c3_link_addr;
  wire [H_W-1:0] c3_events_link_data = park_link ? park_link_data : c3_link_data;
  wire [K-2:0] c3_events_more = c3_more | {{(K - 2) {1'b0}}, park_link_next};
  wire [(K-1)*H_W-1:0] c3_events_more_addr = park_link_next ?
      {{((K - 2) * H_W) {1'b0}}, park_link_next_addr} : c3_more_addr;
  wire [(K-1)*H_W-1:0] c3_events_more_data = park_link_next ?
      {{((K - 2) * H_W) {1'b0}}, park_link_next_data} : c3_more_data;

  // RANGE EVENTS
  wire events_pending;
  // A dropped shadow waits here while the previous report of a placement is out. Stage 3
  // waits for the walk whenever it may start one, decided in stage 2, so the stall that
  // gates the operation pick and the offer engine does not pass through the update.
  wire c3_shadow_lost = c3_op_q == OP_PLACE && c3_failed_q && c3_report_q;
  wire c3_fire = c3_valid_q && !events_pending && !(c3_walk_may_q && !walk_ready) &&
      !(c3_shadow_lost && shadow_lost_wait);

  assign shadow_lost_valid = c3_fire && c3_shadow_lost;
  assign shadow_lost_handle = c3_handle_q;
  assign shadow_lost_channel = c3_channel_q;

  assign stall = c3_valid_q && !c3_fire;

  hfh_hold_events u_events (
      .clk              (clk),
      .rst_n            (rst_n),
      .clear            (clear),
      .fire             (c3_fire),
      .in_channel       (c3_channel_q),
      .in_handle        (c3_handle_q),
      .in_failed        (c3_failed_q),
      .in_close         (ev_close),
      .in_open          (ev_open),
      .in_update        (ev_update),
      .in_lower         (ev_lower),
      .in_first         (first),
      .in_force         (c3_force || c3_park || c3_far_q),
      .in_keep          (c3_park && !c3_far_q),
      .in_drop          (c3_drop || park_drop),
      .in_lost          (c3_lost || park_lost),
      .in_link          (c3_events_link),
      .in_link_addr     (c3_events_link_addr),
      .in_link_data     (c3_events_link_data),
      .in_more          (c3_events_more),
      .in_more_addr     (c3_events_more_addr),
      .in_more_data     (c3_events_more_data),
      .pending          (events_pending),
      .link_we          (link_we),
      .link_addr        (link_addr),
      .link_data        (link_data),
      .free_valid       (free_valid),
      .free_ready       (free_ready),
      .free_handle      (free_handle),
      .rng_valid        (rng_valid),
      .rng_kind         (rng_kind),
      .rng_channel      (rng_channel),
      .rng_slot         (rng_slot),
      .rng_first        (rng_first),
      .rng_end          (rng_end),
      .rng_force_valid  (rng_force_valid),
      .rng_force_channel(rng_force_channel),
      .rng_force_keep   (rng_force_keep),
      .overflow_event   (overflow_event),
      .lost_event       (lost_event)
  );

  // WALK OUTPUTS
  always @* begin
    walk_valid = c3_valid_q && c3_walk && !events_pending;
    walk_mask = walk_snapshot;
    walk_head = walk_heads;
    walk_tail = walk_tails;
    slot_offer_set = c3_slot_set_q & {S{c3_fire}};
  end

  // WRITE ENABLES
  // Every writer's channel is decoded once, and each entry is written by its own enables.
  reg [CHANNELS-1:0] entry_we;
  reg [CHANNELS-1:0] c3_we;
  reg [CHANNELS-1:0] pop_we;
  reg [CHANNELS-1:0] gap_we;
  reg [CHANNELS-1:0] rel_done_we;
  reg [CHANNELS-1:0] hold_we;

  always @* begin : b_enables
    integer c;

    for (c = 0; c < CHANNELS; c = c + 1) begin
      entry_we[c] = c0_fire && c0_channel_d == c[HFH_CH_W-1:0];
      c3_we[c] = c3_fire && c3_channel_q == c[HFH_CH_W-1:0];
      pop_we[c] = pop_valid && pop_channel == c[HFH_CH_W-1:0];
      gap_we[c] = gap_rel_valid && gap_rel_channel == c[HFH_CH_W-1:0];
      rel_done_we[c] = rel_done_valid && rel_done_channel == c[HFH_CH_W-1:0];
      hold_we[c] = offer_hold_valid && offer_hold_channel == c[HFH_CH_W-1:0];
    end
  end

  // CHANNEL PIPELINE CONTROL
  always @(posedge clk or negedge rst_n) begin : b_state
    integer c;

    if (!rst_n) begin
      wake_q <= {CHANNELS{1'b0}};
      busy_q <= {CHANNELS{1'b0}};
      clear_pending_q <= 1'b0;
      clear_channel_q <= {HFH_CH_W{1'b0}};
      released_event <= 1'b0;
      placing <= {CHANNELS{1'b0}};
    end else if (clear) begin
      wake_q <= {CHANNELS{1'b0}};
      busy_q <= {CHANNELS{1'b0}};
      clear_pending_q <= 1'b0;
      released_event <= 1'b0;
      placing <= {CHANNELS{1'b0}};
    end else begin
      released_event <= rel_done_valid;
      if (c0_fire && c0_op_d == OP_CLEAR) begin
        clear_pending_q <= 1'b0;
      end
      if (chan_clear_valid) begin
        clear_pending_q <= 1'b1;
        clear_channel_q <= chan_clear_channel;
      end

      for (c = 0; c < CHANNELS; c = c + 1) begin
        if (entry_we[c]) begin
          busy_q[c]  <= 1'b1;
          placing[c] <= c0_op_d == OP_PLACE;
        end else if (c3_we[c]) begin
          busy_q[c]  <= 1'b0;
          placing[c] <= 1'b0;
        end
        if (gap_we[c] || pop_we[c] || rel_done_we[c]) begin
          wake_q[c] <= 1'b1;
        end else if (entry_we[c] && c0_op_d == OP_WAKE) begin
          wake_q[c] <= 1'b0;
        end else if (wake_in[c]) begin
          wake_q[c] <= 1'b1;
        end
      end
    end
  end

  // SEGMENT TABLE
  hfh_hold_segs #(
      .CHANNELS(CHANNELS)
  ) u_segs (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (clear),
      .advance        (!stall),
      .wr_valid       (c3_fire),
      .wr_channel     (c3_channel_q),
      .wr_we          (c3_we),
      .wr_place       (c3_op_q == OP_PLACE),
      .wr_top         (c3_top_q),
      .wr_seg_valid   (v),
      .wr_first       (first),
      .wr_last        (last),
      .wr_head        (head),
      .wr_tail        (tail),
      .wr_rank        (rank),
      .wr_opened      (opened),
      .wr_asked       (asked),
      .wr_ev_open     (ev_open),
      .wr_ev_close    (ev_close),
      .wr_head_valid  (c3_head_valid),
      .wr_offer       (c3_offer),
      .wr_rel         (c3_rel),
      .wr_front_handle(c3_head),
      .wr_front_first (c3_head_first),
      .pop_we         (pop_we),
      .pop_next       (pop_next),
      .pop_end        (pop_end),
      .pop_keep_offer (pop_keep_offer),
      .gap_we         (gap_we),
      .gap_rel_slot   (gap_rel_slot),
      .rel_done_we    (rel_done_we),
      .hold_we        (hold_we),
      .top_channel    (c0_channel_d),
      .top_value      (top_value),
      .rd_valid       (c1_valid_q),
      .rd_channel     (c1_channel_q),
      .cmp_first      (c2_seg_first),
      .cmp_end        (c2_seg_end),
      .upd_channel    (c3_channel_q),
      .upd_valid      (c3_seg_valid),
      .upd_first      (c3_seg_first),
      .upd_end        (c3_seg_end),
      .upd_head       (c3_seg_head),
      .upd_tail       (c3_seg_tail),
      .upd_rank       (c3_seg_rank),
      .upd_opened     (c3_seg_open),
      .upd_asked      (c3_seg_ask),
      .head_valid     (head_valid),
      .head_handle    (head_handle),
      .head_first     (head_first),
      .rel_want       (rel_want),
      .rel_end        (rel_end),
      .offer_want     (offer_want),
      .seg_any        (segs_any)
  );

  assign seg_any = segs_any | park_valid_q;

  // PARKED RUN STATE
  wire c3_clear_park = c3_op_q == OP_CLEAR && c3_parked_q;

  hfh_ram_1r1w #(
      .WIDTH(PARK_W),
      .DEPTH(CHANNELS)
  ) u_park (
      .clk  (clk),
      .we   (c3_fire && park_write),
      .waddr(c3_channel_q),
      .wdata({c3_top_q, park_new_runs}),
      .re   (c1_valid_q && !stall),
      .raddr(c1_channel_q),
      .rdata(park_rdata)
  );

  always @(posedge clk or negedge rst_n) begin : b_park
    integer c;

    if (!rst_n) begin
      park_valid_q <= {CHANNELS{1'b0}};
      park_retry_q <= {CHANNELS{1'b0}};
      park_count_q <= {(CHANNELS * P_W) {1'b0}};
      park_next_q <= 1'b0;
      park_channel_q <= {HFH_CH_W{1'b0}};
    end else if (clear) begin
      park_valid_q <= {CHANNELS{1'b0}};
      park_retry_q <= {CHANNELS{1'b0}};
      park_count_q <= {(CHANNELS * P_W) {1'b0}};
      park_next_q  <= 1'b0;
    end else begin
      if (park_take) begin
        park_next_q <= 1'b1;
        park_channel_q <= park_pick;
      end else if (park_next_q && (!park_valid_q[park_channel_q] || (c0_fire && c0_park_d))) begin
        park_next_q <= 1'b0;
      end
      for (c = 0; c < CHANNELS; c = c + 1) begin
        // A run inserted, joined or placed, or every run taken into the walk of a reset
        if (c3_we[c] && (park_write || c3_clear_park)) begin
          park_count_q[c*P_W+:P_W] <= c3_clear_park ? {P_W{1'b0}} : park_new_count;
          park_valid_q[c] <= !c3_clear_park && park_new_count != {P_W{1'b0}};
        end
        // Every operation that can make room tries the first run again, and a run that
        // found room lets the next one try.
        if (park_take && park_pick == c[HFH_CH_W-1:0]) begin
          park_retry_q[c] <= 1'b0;
        end else if ((c3_we[c] && !(c3_park_q && c3_keep) && !c3_park_place && !c3_evict) ||
                     pop_we[c]) begin
          park_retry_q[c] <= 1'b1;
        end
      end
    end
  end

endmodule
