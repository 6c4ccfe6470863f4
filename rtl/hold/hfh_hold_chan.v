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
    overflow_event,
    released_event
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hfh_defs.vh"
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
  output reg link_we;
  output reg [H_W-1:0] link_addr;
  output reg [H_W-1:0] link_data;

  // HEADS FOR THE OFFER ENGINE
  output reg [CHANNELS-1:0] head_valid;
  output reg [CHANNELS*H_W-1:0] head_handle;
  output reg [CHANNELS*HFH_SEQ_W-1:0] head_first;
  output reg [CHANNELS-1:0] rel_want;  // head range is real and its release is asked
  output reg [CHANNELS*HFH_SEQ_W-1:0] rel_end;
  output reg [CHANNELS-1:0] offer_want;  // head segment has no range before it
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
  output reg [CHANNELS-1:0] seg_any;
  output wire entry_valid;
  output wire [HFH_CH_W-1:0] entry_channel;
  output wire free_valid;
  input wire free_ready;
  output wire [H_W-1:0] free_handle;

  // RANGES
  output reg rng_valid;
  output reg [HFH_RNG_W-1:0] rng_kind;
  output reg [HFH_CH_W-1:0] rng_channel;
  output reg [K_W-1:0] rng_slot;
  output reg [HFH_SEQ_W-1:0] rng_first;
  output reg [HFH_SEQ_W-1:0] rng_end;
  output reg rng_force_valid;
  output reg [HFH_CH_W-1:0] rng_force_channel;
  output reg overflow_event;
  output reg released_event;

  // SEGMENTS
  reg [CHANNELS*K-1:0] seg_valid_q;
  reg [CHANNELS*K*HFH_SEQ_W-1:0] seg_first_q;
  reg [CHANNELS*K*HFH_SEQ_W-1:0] seg_end_q;
  reg [CHANNELS*K*H_W-1:0] seg_head_q;
  reg [CHANNELS*K*H_W-1:0] seg_tail_q;
  reg [CHANNELS*K*K_W-1:0] seg_rank_q;  // position in sequence order
  reg [CHANNELS*3-1:0] top_q;
  reg [CHANNELS*K-1:0] open_q;  // range before the segment reported
  reg [CHANNELS*K-1:0] ask_q;  // release asked by the gap unit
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
    if (clear_pending_q && !busy_q[clear_channel_q] && !lock[clear_channel_q]) begin
      c0_valid_d = 1'b1;
      c0_op_d = OP_CLEAR;
      c0_channel_d = clear_channel_q;
    end else if (place_valid && !busy_q[place_channel] && !lock[place_channel]) begin
      c0_valid_d = 1'b1;
      c0_op_d = OP_PLACE;
      c0_channel_d = place_channel;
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
  wire [HFH_SEQ_W-1:0] expect_now = c2_fresh_q ? exp_value : c2_expect_q;
  wire [HFH_SEQ_W-1:0] expect_masked = expect_now & mask_of(c2_top_q);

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
  reg [K-1:0] c3_s_ge_first_q;  // s at or after the segment's first
  reg [K-1:0] c3_end_ge_s_q;  // s at or before the segment's end
  reg [K-1:0] c3_e_ge_first_q;
  reg [K-1:0] c3_end_ge_e_q;
  reg [K-1:0] c3_exp_ge_first_q;  // no range before the segment
  reg [K-1:0] c3_exp_ge_end_q;
  reg c3_exp_ge_s_q;
  reg c3_exp_ge_e_q;
  reg [S-1:0] c3_slot_set_q;

  // Segment fields of the stage 2 channel.
  reg [K*HFH_SEQ_W-1:0] c2_seg_first;
  reg [K*HFH_SEQ_W-1:0] c2_seg_end;

  always @* begin : b_c2_read
    integer k;

    for (k = 0; k < K; k = k + 1) begin
      c2_seg_first[k*HFH_SEQ_W+:HFH_SEQ_W] = seg_first_q[(c2_channel_q*K+k)*HFH_SEQ_W+:HFH_SEQ_W];
      c2_seg_end[k*HFH_SEQ_W+:HFH_SEQ_W]   = seg_end_q[(c2_channel_q*K+k)*HFH_SEQ_W+:HFH_SEQ_W];
    end
  end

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
      c1_first_q <= (place_first + {{(HFH_SEQ_W - HFH_CNT_W) {1'b0}}, place_index}) & mask_of(
          place_top
      );
      c1_end_q <= place_end;
      c1_top_q <= (c0_op_d == OP_PLACE) ? place_top : top_q[c0_channel_d*3+:3];
      c1_failed_q <= place_failed;

      c2_op_q <= c1_op_q;
      c2_channel_q <= c1_channel_q;
      c2_handle_q <= c1_handle_q;
      c2_first_q <= c1_first_q;
      c2_end_q <= c1_end_q;
      c2_top_q <= c1_top_q;
      c2_failed_q <= c1_failed_q;

      c3_op_q <= c2_op_q;
      c3_channel_q <= c2_channel_q;
      c3_handle_q <= c2_handle_q;
      c3_first_q <= c2_first_q;
      c3_end_q <= c2_end_q;
      c3_expect_q <= expect_masked;
      c3_top_q <= c2_top_q;
      c3_failed_q <= c2_failed_q;
      for (k = 0; k < K; k = k + 1) begin
        c3_s_ge_first_q[k] <= ge_at(c2_first_q, c2_seg_first[k*HFH_SEQ_W+:HFH_SEQ_W], c2_top_q);
        c3_end_ge_s_q[k] <= ge_at(c2_seg_end[k*HFH_SEQ_W+:HFH_SEQ_W], c2_first_q, c2_top_q);
        c3_e_ge_first_q[k] <= ge_at(c2_end_q, c2_seg_first[k*HFH_SEQ_W+:HFH_SEQ_W], c2_top_q);
        c3_end_ge_e_q[k] <= ge_at(c2_seg_end[k*HFH_SEQ_W+:HFH_SEQ_W], c2_end_q, c2_top_q);
        c3_exp_ge_first_q[k] <= ge_at(
            expect_masked, c2_seg_first[k*HFH_SEQ_W+:HFH_SEQ_W], c2_top_q
        );
        c3_exp_ge_end_q[k] <= ge_at(expect_masked, c2_seg_end[k*HFH_SEQ_W+:HFH_SEQ_W], c2_top_q);
      end
      c3_exp_ge_s_q <= ge_at(expect_masked, c2_first_q, c2_top_q);
      c3_exp_ge_e_q <= ge_at(expect_masked, c2_end_q, c2_top_q);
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
  wire c3_link;
  wire [H_W-1:0] c3_link_addr;
  wire [H_W-1:0] c3_link_data;
  wire [K-2:0] c3_more;  // link writes after the first, in order
  wire [(K-1)*H_W-1:0] c3_more_addr;
  wire [(K-1)*H_W-1:0] c3_more_data;
  wire c3_walk;
  wire [K-1:0] walk_snapshot;
  wire [K-1:0] ev_close;
  wire [K-1:0] ev_open;
  wire [K-1:0] ev_update;
  wire [K*HFH_SEQ_W-1:0] ev_lower;
  wire c3_offer;
  wire c3_rel;
  wire [HFH_SEQ_W-1:0] c3_rel_end;
  wire [H_W-1:0] c3_head;
  wire [HFH_SEQ_W-1:0] c3_head_first;
  wire c3_head_valid;
  reg [K-1:0] c3_seg_valid;
  reg [K*HFH_SEQ_W-1:0] c3_seg_first;
  reg [K*HFH_SEQ_W-1:0] c3_seg_end;
  reg [K*H_W-1:0] c3_seg_head;
  reg [K*H_W-1:0] c3_seg_tail;
  reg [K*K_W-1:0] c3_seg_rank;
  reg [K-1:0] c3_seg_open;
  reg [K-1:0] c3_seg_ask;

  always @* begin : b_c3_read
    integer k;

    for (k = 0; k < K; k = k + 1) begin
      c3_seg_valid[k] = seg_valid_q[c3_channel_q*K+k];
      c3_seg_first[k*HFH_SEQ_W+:HFH_SEQ_W] = seg_first_q[(c3_channel_q*K+k)*HFH_SEQ_W+:HFH_SEQ_W];
      c3_seg_end[k*HFH_SEQ_W+:HFH_SEQ_W] = seg_end_q[(c3_channel_q*K+k)*HFH_SEQ_W+:HFH_SEQ_W];
      c3_seg_head[k*H_W+:H_W] = seg_head_q[(c3_channel_q*K+k)*H_W+:H_W];
      c3_seg_tail[k*H_W+:H_W] = seg_tail_q[(c3_channel_q*K+k)*H_W+:H_W];
      c3_seg_rank[k*K_W+:K_W] = seg_rank_q[(c3_channel_q*K+k)*K_W+:K_W];
      c3_seg_open[k] = open_q[c3_channel_q*K+k];
      c3_seg_ask[k] = ask_q[c3_channel_q*K+k];
    end
  end

  hfh_hold_update u_update (
      .op             (c3_op_q),
      .pkt_handle     (c3_handle_q),
      .pkt_first      (c3_first_q),
      .pkt_end        (c3_end_q),
      .expect_seq     (c3_expect_q),
      .failed         (c3_failed_q),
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
      .link           (c3_link),
      .link_addr      (c3_link_addr),
      .link_data      (c3_link_data),
      .more           (c3_more),
      .more_addr      (c3_more_addr),
      .more_data      (c3_more_data),
      .walk           (c3_walk),
      .walk_snapshot  (walk_snapshot),
      .offer          (c3_offer),
      .rel            (c3_rel),
      .rel_end        (c3_rel_end),
      .front_handle   (c3_head),
      .front_first    (c3_head_first),
      .front_valid    (c3_head_valid)
  );

  // EVENT EMITTER
  reg em_busy_q;
  reg [HFH_CH_W-1:0] em_channel_q;
  reg [K-1:0] em_close_q;
  reg [K-1:0] em_open_q;
  reg [K-1:0] em_real_q;
  reg [K-1:0] em_update_q;
  reg [K*HFH_SEQ_W-1:0] em_lower_q;
  reg [K*HFH_SEQ_W-1:0] em_first_q;
  reg em_force_q;
  reg em_overflow_q;  // the forced release is for a packet the store could not keep
  reg [K-2:0] link_more_q;  // link writes still to go, lowest first
  reg [(K-1)*H_W-1:0] link_more_addr_q;
  reg [(K-1)*H_W-1:0] link_more_data_q;
  reg drop_q;
  reg [H_W-1:0] drop_handle_q;

  wire c3_fire = c3_valid_q && !em_busy_q && !(|link_more_q) && !drop_q &&
      !(c3_walk && !walk_ready);
  assign stall = c3_valid_q && !c3_fire;
  assign free_valid = drop_q;
  assign free_handle = drop_handle_q;

  reg [K-1:0] em_pick;
  reg [K_W-1:0] em_slot;
  reg [HFH_RNG_W-1:0] em_kind;

  reg [K-1:0] rem_close;
  reg [K-1:0] rem_open;
  reg [K-1:0] rem_real;
  reg [K-1:0] rem_update;

  always @* begin : b_emit
    integer k;

    em_pick = {K{1'b0}};
    em_slot = {K_W{1'b0}};
    em_kind = HFH_RNG_CLOSE;
    for (k = K - 1; k >= 0; k = k - 1) begin
      if (em_close_q[k] || em_open_q[k] || em_real_q[k] || em_update_q[k]) begin
        em_pick = {K{1'b0}};
        em_pick[k] = 1'b1;
        em_slot = k[K_W-1:0];
      end
    end
    if (em_close_q[em_slot]) begin
      em_kind = HFH_RNG_CLOSE;
    end else if (em_open_q[em_slot]) begin
      em_kind = HFH_RNG_OPEN;
    end else if (em_real_q[em_slot]) begin
      em_kind = HFH_RNG_REAL;
    end else begin
      em_kind = HFH_RNG_UPDATE;
    end
    rem_close  = em_close_q & ~(em_pick &{K{em_kind == HFH_RNG_CLOSE}});
    rem_open   = em_open_q & ~(em_pick &{K{em_kind == HFH_RNG_OPEN}});
    rem_real   = em_real_q & ~(em_pick &{K{em_kind == HFH_RNG_REAL}});
    rem_update = em_update_q & ~(em_pick &{K{em_kind == HFH_RNG_UPDATE}});
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      em_busy_q <= 1'b0;
      em_close_q <= {K{1'b0}};
      em_open_q <= {K{1'b0}};
      em_real_q <= {K{1'b0}};
      em_update_q <= {K{1'b0}};
      em_force_q <= 1'b0;
      em_overflow_q <= 1'b0;
      link_more_q <= {(K - 1) {1'b0}};
      drop_q <= 1'b0;
      rng_valid <= 1'b0;
      rng_force_valid <= 1'b0;
      overflow_event <= 1'b0;
    end else if (clear) begin
      em_busy_q <= 1'b0;
      em_close_q <= {K{1'b0}};
      em_open_q <= {K{1'b0}};
      em_real_q <= {K{1'b0}};
      em_update_q <= {K{1'b0}};
      em_force_q <= 1'b0;
      em_overflow_q <= 1'b0;
      link_more_q <= {(K - 1) {1'b0}};
      drop_q <= 1'b0;
      rng_valid <= 1'b0;
      rng_force_valid <= 1'b0;
      overflow_event <= 1'b0;
    end else begin
      rng_valid <= 1'b0;
      rng_force_valid <= 1'b0;
      overflow_event <= 1'b0;
      if (em_busy_q) begin
        rng_valid   <= |em_pick;
        em_close_q  <= rem_close;
        em_open_q   <= rem_open;
        em_real_q   <= rem_real;
        em_update_q <= rem_update;
        if (em_force_q) begin
          rng_force_valid <= 1'b1;
          overflow_event <= em_overflow_q;
          em_force_q <= 1'b0;
        end
        em_busy_q <= |(rem_close | rem_open | rem_real | rem_update);
      end
      if (|link_more_q) begin
        link_more_q <= link_more_q >> 1;
      end
      if (drop_q && free_ready) begin
        drop_q <= 1'b0;
      end
      if (c3_fire) begin
        em_busy_q <= |(ev_close | ev_open | ev_update) || c3_force;
        em_close_q <= ev_close;
        em_open_q <= ev_open;
        em_real_q <= ev_open;
        em_update_q <= ev_update;
        em_force_q <= c3_force;
        em_overflow_q <= c3_force && c3_failed_q;
        link_more_q <= c3_more;
        drop_q <= c3_drop;
      end
    end
  end

  always @(posedge clk) begin
    if (c3_fire) begin
      em_channel_q <= c3_channel_q;
      em_lower_q <= ev_lower;
      em_first_q <= first;
      link_more_addr_q <= c3_more_addr;
      link_more_data_q <= c3_more_data;
      drop_handle_q <= c3_handle_q;
      rng_force_channel <= c3_channel_q;
    end else if (|link_more_q) begin
      link_more_addr_q <= link_more_addr_q >> H_W;
      link_more_data_q <= link_more_data_q >> H_W;
    end
    if (em_busy_q) begin
      rng_kind <= em_kind;
      rng_channel <= em_channel_q;
      rng_slot <= em_slot;
      rng_first <= em_lower_q[em_slot*HFH_SEQ_W+:HFH_SEQ_W];
      rng_end <= em_first_q[em_slot*HFH_SEQ_W+:HFH_SEQ_W];
    end
  end

  // LINK AND WALK OUTPUTS
  always @* begin
    link_we = (c3_fire && c3_link) || link_more_q[0];
    link_addr = link_more_q[0] ? link_more_addr_q[0+:H_W] : c3_link_addr;
    link_data = link_more_q[0] ? link_more_data_q[0+:H_W] : c3_link_data;
    walk_valid = c3_valid_q && c3_walk && !em_busy_q && !(|link_more_q) && !drop_q;
    walk_mask = walk_snapshot;
    walk_head = head;
    walk_tail = tail;
    slot_offer_set = c3_slot_set_q & {S{c3_fire}};
  end

  // HEAD SEGMENT OF THE POPPED CHANNEL
  reg pop_last;
  reg [K_W-1:0] pop_seg;

  always @* begin : b_pop_last
    integer k;

    pop_last = 1'b0;
    pop_seg  = {K_W{1'b0}};
    for (k = 0; k < K; k = k + 1) begin
      if (seg_valid_q[pop_channel*K+k] && seg_rank_q[(pop_channel*K+k)*K_W+:K_W] == {K_W{1'b0}}) begin
        pop_seg = k[K_W-1:0];
        pop_last = seg_head_q[(pop_channel*K+k)*H_W+:H_W] == seg_tail_q[(pop_channel*K+k)*H_W+:H_W];
      end
    end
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

  // CHANNEL CONTROL STATE
  // The channel is locked while its candidate is in flight, so stage 3 and a pop never
  // write the same channel in one cycle.
  always @(posedge clk or negedge rst_n) begin : b_state
    integer c;
    integer k;

    if (!rst_n) begin
      seg_valid_q <= {(CHANNELS * K) {1'b0}};
      seg_rank_q <= {(CHANNELS * K * K_W) {1'b0}};
      open_q <= {(CHANNELS * K) {1'b0}};
      ask_q <= {(CHANNELS * K) {1'b0}};
      wake_q <= {CHANNELS{1'b0}};
      busy_q <= {CHANNELS{1'b0}};
      head_valid <= {CHANNELS{1'b0}};
      offer_want <= {CHANNELS{1'b0}};
      rel_want <= {CHANNELS{1'b0}};
      clear_pending_q <= 1'b0;
      clear_channel_q <= {HFH_CH_W{1'b0}};
      released_event <= 1'b0;
      placing <= {CHANNELS{1'b0}};
    end else if (clear) begin
      seg_valid_q <= {(CHANNELS * K) {1'b0}};
      open_q <= {(CHANNELS * K) {1'b0}};
      ask_q <= {(CHANNELS * K) {1'b0}};
      wake_q <= {CHANNELS{1'b0}};
      busy_q <= {CHANNELS{1'b0}};
      head_valid <= {CHANNELS{1'b0}};
      offer_want <= {CHANNELS{1'b0}};
      rel_want <= {CHANNELS{1'b0}};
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
        // OPERATIONS AND WAKE-UPS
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

        // STAGE 3 WRITE
        if (c3_we[c]) begin
          for (k = 0; k < K; k = k + 1) begin
            seg_valid_q[c*K+k] <= v[k];
            seg_rank_q[(c*K+k)*K_W+:K_W] <= rank[k*K_W+:K_W];
            open_q[c*K+k] <= (opened[k] | ev_open[k]) & ~ev_close[k];
            ask_q[c*K+k] <= (asked[k] & v[k] & ~ev_close[k]) |
                (gap_we[c] && gap_rel_slot == k[K_W-1:0]);
          end
          head_valid[c] <= c3_head_valid;
          offer_want[c] <= c3_head_valid && c3_offer;
          rel_want[c]   <= c3_rel;
        end

        // HEAD TAKEN BY THE OFFER ENGINE
        if (pop_we[c]) begin
          for (k = 0; k < K; k = k + 1) begin
            if (pop_last && k[K_W-1:0] == pop_seg) begin
              seg_valid_q[c*K+k] <= 1'b0;
              open_q[c*K+k] <= 1'b0;
              ask_q[c*K+k] <= 1'b0;
            end else if (pop_last && seg_valid_q[c*K+k]) begin
              seg_rank_q[(c*K+k)*K_W+:K_W] <= seg_rank_q[(c*K+k)*K_W+:K_W] - 1'b1;
            end
          end
          offer_want[c] <= pop_keep_offer && !pop_last;
          head_valid[c] <= !pop_last;
        end

        // GAP RELEASE ASKED
        if (gap_we[c] && !c3_we[c]) begin
          for (k = 0; k < K; k = k + 1) begin
            if (gap_rel_slot == k[K_W-1:0]) begin
              ask_q[c*K+k] <= 1'b1;
            end
          end
        end

        // ANSWERS OF THE ARBITER
        if (rel_done_we[c]) begin
          rel_want[c] <= 1'b0;
        end
        if (hold_we[c]) begin
          offer_want[c] <= 1'b0;
          rel_want[c]   <= 1'b0;
        end
      end
    end
  end

  always @* begin : b_seg_any
    integer c;

    for (c = 0; c < CHANNELS; c = c + 1) begin
      seg_any[c] = |seg_valid_q[c*K+:K];
    end
  end

  // CHANNEL DATA
  // Bounds, handles and the width are only read while a valid bit says so, so they have no
  // reset.
  always @(posedge clk) begin : b_data
    integer c;
    integer k;

    for (c = 0; c < CHANNELS; c = c + 1) begin
      if (c3_we[c]) begin
        for (k = 0; k < K; k = k + 1) begin
          seg_first_q[(c*K+k)*HFH_SEQ_W+:HFH_SEQ_W] <= first[k*HFH_SEQ_W+:HFH_SEQ_W];
          seg_end_q[(c*K+k)*HFH_SEQ_W+:HFH_SEQ_W] <= last[k*HFH_SEQ_W+:HFH_SEQ_W];
          seg_head_q[(c*K+k)*H_W+:H_W] <= head[k*H_W+:H_W];
          seg_tail_q[(c*K+k)*H_W+:H_W] <= tail[k*H_W+:H_W];
        end
        if (c3_op_q == OP_PLACE) begin
          top_q[c*3+:3] <= c3_top_q;
        end
        head_handle[c*H_W+:H_W] <= c3_head;
        head_first[c*HFH_SEQ_W+:HFH_SEQ_W] <= c3_head_first;
        rel_end[c*HFH_SEQ_W+:HFH_SEQ_W] <= c3_rel_end;
      end
      if (pop_we[c]) begin
        for (k = 0; k < K; k = k + 1) begin
          if (!pop_last && k[K_W-1:0] == pop_seg) begin
            seg_head_q[(c*K+k)*H_W+:H_W] <= pop_next;
            seg_first_q[(c*K+k)*HFH_SEQ_W+:HFH_SEQ_W] <= pop_end;
          end
        end
        head_handle[c*H_W+:H_W] <= pop_next;
        head_first[c*HFH_SEQ_W+:HFH_SEQ_W] <= pop_end;
      end
    end
  end

endmodule
