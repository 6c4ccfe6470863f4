// Hold placement: the queue to the channel pipeline, shadows, new sessions and the start offer.

module hfh_hold_place (
    clk,
    rst_n,
    clear,
    slot_place_valid,
    slot_place_ready,
    slot_place_handle,
    slot_place_channel,
    slot_place_first,
    slot_place_end,
    slot_place_index,
    slot_place_count,
    slot_place_top,
    slot_place_plen,
    slot_place_poff,
    slot_place_moff,
    slot_place_lenfmt,
    slot_place_seqw,
    slot_place_time,
    slot_place_recovered,
    slot_place_shadow,
    slot_place_new,
    slot_place_after,
    slot_place_winner,
    slot_place_report,
    shadow_push_ready,
    dec_new,
    dec_channel,
    dec_after,
    slot_open,
    slot_calc,
    slot_after,
    slot_channel,
    slot_first,
    slot_started,
    slot_withhold,
    st_done_valid,
    st_done_handle,
    st_done_ok,
    shadow_lost_match,
    shadow_lost_channel,
    withhold,
    withhold_now,
    slots_offer_valid,
    slots_offer_slot,
    slots_offer_handle,
    slots_offer_channel,
    slots_offer_first,
    slots_offer_end,
    slots_offer_count,
    slots_offer_plen,
    slots_offer_poff,
    slots_offer_moff,
    slots_offer_lenfmt,
    slots_offer_seqw,
    slots_offer_time,
    slots_offer_recovered,
    slots_offer_res,
    slots_offer_bad,
    slots_offer_taken,
    slots_grant_valid,
    slot_offer_valid,
    slot_offer_slot,
    slot_offer_handle,
    slot_offer_channel,
    slot_offer_first,
    slot_offer_end,
    slot_offer_count,
    slot_offer_plen,
    slot_offer_poff,
    slot_offer_moff,
    slot_offer_lenfmt,
    slot_offer_seqw,
    slot_offer_time,
    slot_offer_recovered,
    slot_offer_res,
    slot_offer_bad,
    use_session,
    slot_offer_taken,
    slot_grant_valid,
    slot_grant_slot,
    slot_grant_action,
    res_valid,
    res_bad,
    res_handle,
    chan_busy,
    arb_wake,
    slot_wake_valid,
    slot_wake_channel,
    wake,
    session_started,
    session_drain,
    chan_clear_valid,
    chan_clear_channel,
    done_valid,
    done_divert,
    done_bad,
    done_handle,
    done_channel,
    done_first,
    done_end,
    done_index,
    done_count,
    done_plen,
    done_poff,
    done_moff,
    done_lenfmt,
    done_seqw,
    done_time,
    done_recovered,
    replace_valid,
    place_valid,
    place_ready,
    place_fire,
    place_handle,
    place_channel,
    place_first,
    place_index,
    place_end,
    place_count,
    place_top,
    place_plen,
    place_poff,
    place_moff,
    place_lenfmt,
    place_seqw,
    place_time,
    place_recovered,
    place_report,
    pq_push,
    pq_push_channel,
    pq_pop,
    pq_stale,
    shadow_valid,
    shadow_channel,
    shadow_free_valid,
    shadow_free_ready,
    shadow_free_handle,
    session_free_valid,
    session_free_ready,
    session_free_handle,
    stale_free_valid,
    stale_free_ready,
    stale_free_handle
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hfh_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Channels kept in state; smaller only for formal runs
  parameter integer CHANNELS = HFH_CHANNELS;

  localparam S = HFH_SOURCES;
  localparam H_W = HFH_HANDLE_W;
  localparam SRC_W = 3;
  localparam [SRC_W-1:0] SESSION_SLOT = 3'd7;  // grant of a start offer

  input wire clk;
  input wire rst_n;
  input wire clear;

  // SETTLED PACKETS OF THE SOURCE REGISTERS
  input wire slot_place_valid;
  output wire slot_place_ready;
  input wire [H_W-1:0] slot_place_handle;
  input wire [HFH_CH_W-1:0] slot_place_channel;
  input wire [HFH_SEQ_W-1:0] slot_place_first;
  input wire [HFH_SEQ_W-1:0] slot_place_end;
  input wire [HFH_CNT_W-1:0] slot_place_index;
  input wire [HFH_CNT_W-1:0] slot_place_count;
  input wire [2:0] slot_place_top;
  input wire [HFH_PLEN_W-1:0] slot_place_plen;
  input wire [HFH_POFF_W-1:0] slot_place_poff;
  input wire [HFH_MOFF_W-1:0] slot_place_moff;
  input wire [3:0] slot_place_lenfmt;
  input wire [3:0] slot_place_seqw;
  input wire [HFH_TS_W-1:0] slot_place_time;
  input wire slot_place_recovered;
  input wire slot_place_shadow;
  input wire slot_place_new;
  input wire slot_place_after;
  input wire [H_W-1:0] slot_place_winner;
  input wire slot_place_report;  // a shadow or former shadow not yet reported lost
  output wire shadow_push_ready;

  // NEW-SESSION PACKETS NOT YET SETTLED
  input wire [S-1:0] dec_new;  // held with the new-session flag this cycle
  input wire [S*HFH_CH_W-1:0] dec_channel;
  output wire [S-1:0] dec_after;
  input wire [S-1:0] slot_open;
  input wire [S-1:0] slot_calc;
  input wire [S-1:0] slot_after;
  input wire [S*HFH_CH_W-1:0] slot_channel;
  input wire [S*HFH_SEQ_W-1:0] slot_first;
  output wire [S-1:0] slot_started;

  // FORMER SHADOWS ON THEIR WAY TO A SEGMENT
  input wire [S-1:0] slot_withhold;
  input wire st_done_valid;
  input wire [H_W-1:0] st_done_handle;
  input wire st_done_ok;
  output wire shadow_lost_match;
  output wire [HFH_CH_W-1:0] shadow_lost_channel;
  output reg [CHANNELS-1:0] withhold;  // offers of the channel wait, from flops
  output reg [CHANNELS-1:0] withhold_now;  // the same, with this cycle's checks

  // SOURCE REGISTER OFFERS AND THE START OFFER
  input wire slots_offer_valid;
  input wire [SRC_W-1:0] slots_offer_slot;
  input wire [H_W-1:0] slots_offer_handle;
  input wire [HFH_CH_W-1:0] slots_offer_channel;
  input wire [HFH_SEQ_W-1:0] slots_offer_first;
  input wire [HFH_SEQ_W-1:0] slots_offer_end;
  input wire [HFH_CNT_W-1:0] slots_offer_count;
  input wire [HFH_PLEN_W-1:0] slots_offer_plen;
  input wire [HFH_POFF_W-1:0] slots_offer_poff;
  input wire [HFH_MOFF_W-1:0] slots_offer_moff;
  input wire [3:0] slots_offer_lenfmt;
  input wire [3:0] slots_offer_seqw;
  input wire [HFH_TS_W-1:0] slots_offer_time;
  input wire slots_offer_recovered;
  input wire slots_offer_res;
  input wire slots_offer_bad;
  output wire slots_offer_taken;
  output wire slots_grant_valid;
  output wire slot_offer_valid;
  output wire [SRC_W-1:0] slot_offer_slot;
  output wire [H_W-1:0] slot_offer_handle;
  output wire [HFH_CH_W-1:0] slot_offer_channel;
  output wire [HFH_SEQ_W-1:0] slot_offer_first;
  output wire [HFH_SEQ_W-1:0] slot_offer_end;
  output wire [HFH_CNT_W-1:0] slot_offer_count;
  output wire [HFH_PLEN_W-1:0] slot_offer_plen;
  output wire [HFH_POFF_W-1:0] slot_offer_poff;
  output wire [HFH_MOFF_W-1:0] slot_offer_moff;
  output wire [3:0] slot_offer_lenfmt;
  output wire [3:0] slot_offer_seqw;
  output wire [HFH_TS_W-1:0] slot_offer_time;
  output wire slot_offer_recovered;
  output wire slot_offer_res;
  output wire slot_offer_bad;
  output wire use_session;  // the start offer goes to the offer engine
  input wire slot_offer_taken;
  input wire slot_grant_valid;
  input wire [SRC_W-1:0] slot_grant_slot;
  input wire [HFH_ACT_W-1:0] slot_grant_action;

  // CHECKS, CHANNEL STATE, RESETS
  input wire [S-1:0] res_valid;
  input wire [S-1:0] res_bad;
  input wire [S*H_W-1:0] res_handle;
  input wire [CHANNELS-1:0] chan_busy;
  input wire [HFH_CHANNELS-1:0] arb_wake;
  input wire slot_wake_valid;
  input wire [HFH_CH_W-1:0] slot_wake_channel;
  output reg [CHANNELS-1:0] wake;
  output wire [CHANNELS-1:0] session_started;
  output wire [CHANNELS-1:0] session_drain;
  input wire chan_clear_valid;
  input wire [HFH_CH_W-1:0] chan_clear_channel;

  // HOLD LANE DIVERSIONS
  input wire done_valid;
  input wire done_divert;
  input wire done_bad;
  input wire [H_W-1:0] done_handle;
  input wire [HFH_CH_W-1:0] done_channel;
  input wire [HFH_SEQ_W-1:0] done_first;
  input wire [HFH_SEQ_W-1:0] done_end;
  input wire [HFH_CNT_W-1:0] done_index;
  input wire [HFH_CNT_W-1:0] done_count;
  input wire [HFH_PLEN_W-1:0] done_plen;
  input wire [HFH_POFF_W-1:0] done_poff;
  input wire [HFH_MOFF_W-1:0] done_moff;
  input wire [3:0] done_lenfmt;
  input wire [3:0] done_seqw;
  input wire [HFH_TS_W-1:0] done_time;
  input wire done_recovered;
  output wire replace_valid;

  // PLACEMENTS TO THE CHANNEL PIPELINE AND THE DESCRIPTORS
  output wire place_valid;
  input wire place_ready;
  output wire place_fire;
  output wire [H_W-1:0] place_handle;
  output wire [HFH_CH_W-1:0] place_channel;
  output wire [HFH_SEQ_W-1:0] place_first;
  output wire [HFH_CNT_W-1:0] place_index;
  output wire [HFH_SEQ_W-1:0] place_end;
  output wire [HFH_CNT_W-1:0] place_count;
  output wire [2:0] place_top;
  output wire [HFH_PLEN_W-1:0] place_plen;
  output wire [HFH_POFF_W-1:0] place_poff;
  output wire [HFH_MOFF_W-1:0] place_moff;
  output wire [3:0] place_lenfmt;
  output wire [3:0] place_seqw;
  output wire [HFH_TS_W-1:0] place_time;
  output wire place_recovered;
  output wire place_report;

  // QUEUE AND SHADOW STATE FOR THE BUSY FLAGS
  output wire pq_push;
  output wire [HFH_CH_W-1:0] pq_push_channel;
  output wire pq_pop;
  input wire pq_stale;  // head of a channel reset while it waited
  output wire [3:0] shadow_valid;
  output wire [4*HFH_CH_W-1:0] shadow_channel;

  // FREES
  output wire shadow_free_valid;
  input wire shadow_free_ready;
  output wire [H_W-1:0] shadow_free_handle;
  output wire session_free_valid;
  input wire session_free_ready;
  output wire [H_W-1:0] session_free_handle;
  output wire stale_free_valid;
  input wire stale_free_ready;
  output wire [H_W-1:0] stale_free_handle;

  // PLACEMENTS
  // Source registers hand their settled packets to a queue, so a register is free again a
  // cycle after its check even while the packet's channel is locked. A packet diverted on
  // the hold lane goes back to the head of its channel before the queue.
  localparam PQ_W = H_W + HFH_CH_W + 2 * HFH_SEQ_W + 2 * HFH_CNT_W + 3 + HFH_PLEN_W +
      HFH_POFF_W + HFH_MOFF_W + 4 + 4 + HFH_TS_W + 2;

  wire [PQ_W-1:0] slot_request = {
    slot_place_handle,
    slot_place_channel,
    slot_place_first,
    slot_place_end,
    slot_place_index,
    slot_place_count,
    slot_place_top,
    slot_place_plen,
    slot_place_poff,
    slot_place_moff,
    slot_place_lenfmt,
    slot_place_seqw,
    slot_place_time,
    slot_place_recovered,
    slot_place_report
  };
  wire [PQ_W-1:0] pq_push_data;
  wire shadow_promote_valid;
  wire [PQ_W-1:0] shadow_promote_data;
  wire pq_full;
  wire pq_empty;
  wire [PQ_W-1:0] pq_head;
  wire [2:0] pq_count;

  hfh_fifo #(
      .WIDTH(PQ_W),
      .DEPTH(4)
  ) u_place_queue (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .push(pq_push),
      .push_data(pq_push_data),
      .full(pq_full),
      .pop(pq_pop),
      .pop_data(pq_head),
      .empty(pq_empty),
      .count(pq_count)
  );

  // Queue order: promoted shadows, source registers, then new-session packets of a channel
  // whose session has started.
  wire slot_place_session;
  wire [CHANNELS-1:0] session_claim;
  wire session_push_ready;
  wire session_promote_valid;
  wire session_promote_ready;
  wire [PQ_W-1:0] session_promote_data;
  wire slot_to_queue = slot_place_valid && !slot_place_shadow && !slot_place_session;

  assign pq_push = ~pq_full && (shadow_promote_valid || slot_to_queue || session_promote_valid);
  assign pq_push_data = shadow_promote_valid ? shadow_promote_data :
      slot_to_queue ? slot_request : session_promote_data;
  assign slot_place_ready = slot_place_session ? session_push_ready :
      slot_place_shadow ? shadow_push_ready : ~pq_full && !shadow_promote_valid;
  assign session_promote_ready = ~pq_full && !shadow_promote_valid && !slot_to_queue;

  wire [3:0] shadow_withhold;

  // SHADOWS
  // A shadow whose check passed waits here for its winner: freed when the winner passes,
  // placed as a held packet when it fails.

  hfh_hold_shadow #(
      .DATA_W(PQ_W)
  ) u_shadow (
      .clk               (clk),
      .rst_n             (rst_n),
      .clear             (clear),
      .push_valid        (slot_place_valid && slot_place_shadow),
      .push_ready        (shadow_push_ready),
      .push_data         (slot_request),
      .push_channel      (slot_place_channel),
      .push_handle       (slot_place_handle),
      .push_winner       (slot_place_winner),
      .res_valid         (res_valid),
      .res_bad           (res_bad),
      .res_handle        (res_handle),
      .chan_clear_valid  (chan_clear_valid),
      .chan_clear_channel(chan_clear_channel),
      .st_done_valid     (st_done_valid),
      .st_done_handle    (st_done_handle),
      .st_done_ok        (st_done_ok),
      .lost_match        (shadow_lost_match),
      .lost_channel      (shadow_lost_channel),
      .promote_valid     (shadow_promote_valid),
      .promote_ready     (~pq_full),
      .promote_data      (shadow_promote_data),
      .free_valid        (shadow_free_valid),
      .free_ready        (shadow_free_ready),
      .free_handle       (shadow_free_handle),
      .entry_valid       (shadow_valid),
      .entry_channel     (shadow_channel),
      .entry_withhold    (shadow_withhold)
  );

  wire [H_W-1:0] pq_handle;
  wire [HFH_CH_W-1:0] pq_channel;
  wire [HFH_SEQ_W-1:0] pq_first;
  wire [HFH_SEQ_W-1:0] pq_end;
  wire [HFH_CNT_W-1:0] pq_index;
  wire [HFH_CNT_W-1:0] pq_count_msgs;
  wire [2:0] pq_top;
  wire [HFH_PLEN_W-1:0] pq_plen;
  wire [HFH_POFF_W-1:0] pq_poff;
  wire [HFH_MOFF_W-1:0] pq_moff;
  wire [3:0] pq_lenfmt;
  wire [3:0] pq_seqw;
  wire [HFH_TS_W-1:0] pq_time;
  wire pq_recovered;
  wire pq_report;

  assign {pq_handle, pq_channel, pq_first, pq_end, pq_index, pq_count_msgs, pq_top, pq_plen,
          pq_poff, pq_moff, pq_lenfmt, pq_seqw, pq_time, pq_recovered, pq_report} = pq_head;

  assign replace_valid = done_valid && done_divert && !done_bad;
  wire pq_live = !pq_empty && !pq_stale;
  assign place_valid = replace_valid || pq_live;
  assign place_handle = replace_valid ? done_handle : pq_handle;
  assign place_channel = replace_valid ? done_channel : pq_channel;
  assign place_first = replace_valid ? done_first : pq_first;
  assign place_index = replace_valid ? done_index : pq_index;
  assign place_end = replace_valid ? done_end : pq_end;
  assign place_count = replace_valid ? done_count : pq_count_msgs;
  assign place_top = replace_valid ? top_of(done_seqw) : pq_top;
  assign place_plen = replace_valid ? done_plen : pq_plen;
  assign place_poff = replace_valid ? done_poff : pq_poff;
  assign place_moff = replace_valid ? done_moff : pq_moff;
  assign place_lenfmt = replace_valid ? done_lenfmt : pq_lenfmt;
  assign place_seqw = replace_valid ? done_seqw : pq_seqw;
  assign place_time = replace_valid ? done_time : pq_time;
  assign place_recovered = replace_valid ? done_recovered : pq_recovered;
  assign place_report = !replace_valid && pq_report;
  assign place_fire = place_valid && place_ready;

  function [2:0] top_of;
    input [3:0] seqw;
    begin
      top_of = (seqw == 4'd0 || seqw > 4'd8) ? 3'd7 : seqw[2:0] - 3'd1;
    end
  endfunction


  assign pq_pop = (place_ready && !replace_valid && pq_live) ||
      (!pq_empty && pq_stale && stale_free_ready);

  // NEW SESSIONS
  // New-session packets wait in the session table, apart from the segments, until the
  // old session of their channel has drained.
  wire drain_wake_valid;
  wire [HFH_CH_W-1:0] drain_wake_channel;
  wire session_offer_valid;
  wire [PQ_W-1:0] session_offer_data;
  wire session_offer_wait;

  // A new-session packet decided before its channel's start grant belongs to the started
  // session and is placed. One decided after it waits for the next switch.
  assign slot_place_session = slot_place_new &&
      !(session_started[slot_place_channel] && !slot_place_after);

  genvar gn;
  generate
    for (gn = 0; gn < S; gn = gn + 1) begin : g_after
      assign dec_after[gn] = session_claim[dec_channel[gn*HFH_CH_W+:HFH_CH_W]];
      assign slot_started[gn] = session_started[slot_channel[gn*HFH_CH_W+:HFH_CH_W]];
    end
  endgenerate

  hfh_hold_session #(
      .CHANNELS(CHANNELS),
      .DATA_W  (PQ_W)
  ) u_session (
      .clk               (clk),
      .rst_n             (rst_n),
      .clear             (clear),
      .push_valid        (slot_place_valid && slot_place_session),
      .push_ready        (session_push_ready),
      .push_data         (slot_request),
      .push_handle       (slot_place_handle),
      .push_channel      (slot_place_channel),
      .push_first        (slot_place_first),
      .push_top          (slot_place_top),
      .started           (session_started),
      .claim             (session_claim),
      .drain             (session_drain),
      .drain_wake_valid  (drain_wake_valid),
      .drain_wake_channel(drain_wake_channel),
      .dec_new           (dec_new),
      .dec_channel       (dec_channel),
      .slot_open         (slot_open),
      .slot_calc         (slot_calc),
      .slot_after        (slot_after),
      .slot_channel      (slot_channel),
      .slot_first        (slot_first),
      .old_busy          (chan_busy),
      .arb_wake          (arb_wake),
      .chan_clear_valid  (chan_clear_valid),
      .chan_clear_channel(chan_clear_channel),
      .offer_valid       (session_offer_valid),
      .offer_data        (session_offer_data),
      .offer_taken       (slot_offer_taken && use_session),
      .offer_wait        (session_offer_wait),
      .grant_valid       (slot_grant_valid && slot_grant_slot == SESSION_SLOT),
      .grant_action      (slot_grant_action),
      .promote_valid     (session_promote_valid),
      .promote_ready     (session_promote_ready),
      .promote_data      (session_promote_data),
      .free_valid        (session_free_valid),
      .free_ready        (session_free_ready),
      .free_handle       (session_free_handle)
  );

  // Source register offers go first. A start offer keeps the port from its take until its
  // grant, so the grant's check state is its own.
  wire [H_W-1:0] start_handle;
  wire [HFH_CH_W-1:0] start_channel;
  wire [HFH_SEQ_W-1:0] start_first;
  wire [HFH_SEQ_W-1:0] start_end;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [HFH_CNT_W-1:0] start_index;  // always 0 for a new-session packet
  wire [2:0] start_top;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [HFH_CNT_W-1:0] start_count;
  wire [HFH_PLEN_W-1:0] start_plen;
  wire [HFH_POFF_W-1:0] start_poff;
  wire [HFH_MOFF_W-1:0] start_moff;
  wire [3:0] start_lenfmt;
  wire [3:0] start_seqw;
  wire [HFH_TS_W-1:0] start_time;
  wire start_recovered;
  /* verilator lint_off UNUSEDSIGNAL */
  wire start_report;  // never set for a new-session packet
  /* verilator lint_on UNUSEDSIGNAL */

  assign {start_handle, start_channel, start_first, start_end, start_index, start_count,
          start_top, start_plen, start_poff, start_moff, start_lenfmt, start_seqw, start_time,
          start_recovered, start_report} = session_offer_data;

  assign use_session = session_offer_wait || (!slots_offer_valid && session_offer_valid);
  assign slot_offer_valid = use_session ? session_offer_valid : slots_offer_valid;
  assign slot_offer_slot = use_session ? SESSION_SLOT : slots_offer_slot;
  assign slot_offer_handle = use_session ? start_handle : slots_offer_handle;
  assign slot_offer_channel = use_session ? start_channel : slots_offer_channel;
  assign slot_offer_first = use_session ? start_first : slots_offer_first;
  assign slot_offer_end = use_session ? start_end : slots_offer_end;
  assign slot_offer_count = use_session ? start_count : slots_offer_count;
  assign slot_offer_plen = use_session ? start_plen : slots_offer_plen;
  assign slot_offer_poff = use_session ? start_poff : slots_offer_poff;
  assign slot_offer_moff = use_session ? start_moff : slots_offer_moff;
  assign slot_offer_lenfmt = use_session ? start_lenfmt : slots_offer_lenfmt;
  assign slot_offer_seqw = use_session ? start_seqw : slots_offer_seqw;
  assign slot_offer_time = use_session ? start_time : slots_offer_time;
  assign slot_offer_recovered = use_session ? start_recovered : slots_offer_recovered;
  assign slot_offer_res = use_session || slots_offer_res;
  assign slot_offer_bad = !use_session && slots_offer_bad;

  // WAKE-UPS

  always @* begin
    wake = arb_wake[CHANNELS-1:0];
    if (slot_wake_valid) begin
      wake[slot_wake_channel] = 1'b1;
    end
    if (drain_wake_valid) begin
      wake[drain_wake_channel] = 1'b1;
    end
  end

  // WITHHELD CHANNELS
  // The placement queue's channels and report bits are kept in flops beside it, oldest
  // first, so every queued former shadow withholds its channel.
  reg [3:0] side_valid_q;
  reg [3:0] side_hold_q;
  reg [4*HFH_CH_W-1:0] side_channel_q;
  /* verilator lint_off UNUSEDSIGNAL */
  reg [2:0] side_slot;  // never 4, because a full queue takes no push
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin : b_side
    integer i;

    if (!rst_n) begin
      side_valid_q <= 4'b0000;
      side_hold_q  <= 4'b0000;
    end else if (clear) begin
      side_valid_q <= 4'b0000;
      side_hold_q  <= 4'b0000;
    end else begin
      if (pq_pop) begin
        for (i = 0; i < 3; i = i + 1) begin
          side_valid_q[i] <= side_valid_q[i+1];
          side_hold_q[i] <= side_hold_q[i+1];
          side_channel_q[i*HFH_CH_W+:HFH_CH_W] <= side_channel_q[(i+1)*HFH_CH_W+:HFH_CH_W];
        end
        side_valid_q[3] <= 1'b0;
        side_hold_q[3]  <= 1'b0;
      end
      if (pq_push) begin
        side_valid_q[side_slot[1:0]] <= 1'b1;
        side_hold_q[side_slot[1:0]] <= pq_push_data[0];
        side_channel_q[side_slot[1:0]*HFH_CH_W+:HFH_CH_W] <= pq_push_channel;
      end
    end
  end

  always @* begin
    side_slot = pq_count - {2'b00, pq_pop};
  end

  always @* begin : b_withhold
    integer c;
    integer g;
    integer i;

    for (c = 0; c < CHANNELS; c = c + 1) begin
      withhold_now[c] = 1'b0;
      for (g = 0; g < S; g = g + 1) begin
        if (slot_withhold[g] && slot_channel[g*HFH_CH_W+:HFH_CH_W] == c[HFH_CH_W-1:0]) begin
          withhold_now[c] = 1'b1;
        end
      end
      for (i = 0; i < 4; i = i + 1) begin
        if ((shadow_withhold[i] && shadow_channel[i*HFH_CH_W+:HFH_CH_W] == c[HFH_CH_W-1:0]) ||
            (side_valid_q[i] && side_hold_q[i] &&
             side_channel_q[i*HFH_CH_W+:HFH_CH_W] == c[HFH_CH_W-1:0])) begin
          withhold_now[c] = 1'b1;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      withhold <= {CHANNELS{1'b0}};
    end else if (clear) begin
      withhold <= {CHANNELS{1'b0}};
    end else begin
      withhold <= withhold_now;
    end
  end

  // CHANNEL OF A QUEUE PUSH
  assign pq_push_channel = shadow_promote_valid ?
      shadow_promote_data[PQ_W-H_W-1-:HFH_CH_W] : slot_to_queue ? slot_place_channel :
      session_promote_data[PQ_W-H_W-1-:HFH_CH_W];

  assign stale_free_valid = !pq_empty && pq_stale;
  assign stale_free_handle = pq_handle;
  assign slots_offer_taken = slot_offer_taken && !use_session;
  assign slots_grant_valid = slot_grant_valid && slot_grant_slot != SESSION_SLOT;

endmodule
