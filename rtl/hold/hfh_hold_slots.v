// Hold source registers: the packet of each source whose frame check is open or unsettled.

module hfh_hold_slots (
    clk,
    rst_n,
    clear,
    dec_valid,
    dec_action,
    dec_handle,
    dec_channel,
    dec_seq,
    dec_skip,
    dec_count,
    dec_plen,
    dec_poff,
    dec_moff,
    dec_lenfmt,
    dec_seqw,
    dec_time,
    dec_flags,
    dec_winner,
    dec_first,
    dec_after,
    res_valid,
    res_bad,
    res_handle,
    admit_valid,
    admit_divert,
    admit_index,
    chan_clear_valid,
    chan_clear_channel,
    st_done_valid,
    st_done_handle,
    st_done_ok,
    lost_match,
    lost_channel,
    slot_withhold,
    slot_valid,
    slot_kept,
    queue_kept,
    queue_kept_channel,
    withhold,
    slot_open,
    slot_calc,
    slot_after,
    slot_started,
    slot_channel,
    slot_first,
    slot_top,
    slot_offer_set,
    offer_valid,
    offer_slot,
    offer_handle,
    offer_channel,
    offer_first,
    offer_end,
    offer_count,
    offer_plen,
    offer_poff,
    offer_moff,
    offer_lenfmt,
    offer_seqw,
    offer_time,
    offer_flags,
    offer_res,
    offer_bad,
    offer_taken,
    grant_valid,
    grant_slot,
    grant_action,
    grant_winner,
    grant_lost,
    wake_valid,
    wake_channel,
    place_valid,
    place_ready,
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
    place_flags,
    place_shadow,
    place_new,
    place_after,
    place_winner,
    place_report,
    shadow_ready,
    free_valid,
    free_ready,
    free_handle
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hfh_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam S = HFH_SOURCES;
  localparam H_W = HFH_HANDLE_W;
  localparam SRC_W = 3;
  localparam KIND_W = 2;
  localparam [KIND_W-1:0] KIND_HELD = 2'd0;
  localparam [KIND_W-1:0] KIND_SHADOW = 2'd1;
  localparam [KIND_W-1:0] KIND_DIRECT = 2'd2;
  localparam [KIND_W-1:0] KIND_RELEASED = 2'd3;  // on the hold lane with its check open

  input wire clk;
  input wire rst_n;
  input wire clear;

  // DECISIONS OF THE FIVE SOURCES
  input wire [S-1:0] dec_valid;
  input wire [S*HFH_ACT_W-1:0] dec_action;
  input wire [S*H_W-1:0] dec_handle;
  input wire [S*HFH_CH_W-1:0] dec_channel;
  input wire [S*HFH_SEQ_W-1:0] dec_seq;
  input wire [S*HFH_SKIP_W-1:0] dec_skip;
  input wire [S*HFH_CNT_W-1:0] dec_count;
  input wire [S*HFH_PLEN_W-1:0] dec_plen;
  input wire [S*HFH_POFF_W-1:0] dec_poff;
  input wire [S*HFH_MOFF_W-1:0] dec_moff;
  input wire [S*4-1:0] dec_lenfmt;
  input wire [S*4-1:0] dec_seqw;
  input wire [S*HFH_TS_W-1:0] dec_time;
  input wire [S*3-1:0] dec_flags;
  input wire [S*H_W-1:0] dec_winner;
  input wire [S-1:0] dec_first;  // HOLD of a first packet after a reset, which starts a promotion
  input wire [S-1:0] dec_after;  // its channel's new session has started

  // CHECKS AND ADMISSION REPORTS
  input wire [S-1:0] res_valid;
  input wire [S-1:0] res_bad;
  input wire [S*H_W-1:0] res_handle;
  input wire [S-1:0] admit_valid;
  input wire [S-1:0] admit_divert;
  input wire [S*HFH_CNT_W-1:0] admit_index;
  input wire chan_clear_valid;
  input wire [HFH_CH_W-1:0] chan_clear_channel;

  // STORE FAILURES OF SHADOWS
  input wire st_done_valid;
  input wire [H_W-1:0] st_done_handle;
  input wire st_done_ok;
  output wire lost_match;  // a shadow in a register failed in the store, report it
  output reg [HFH_CH_W-1:0] lost_channel;
  output reg [S-1:0] slot_withhold;  // a former shadow whose check passed waits here

  // TO THE CHANNEL PIPELINE
  output reg [S-1:0] slot_valid;  // held packet with its check open, may be offered
  output reg [S-1:0] slot_kept;  // held, shadow or diverted packet not yet settled
  output wire [S-1:0] queue_kept;  // a queued diverted packet waits for its placement
  output wire [S*HFH_CH_W-1:0] queue_kept_channel;
  output wire [S-1:0] withhold;  // keep the source's ready handle back
  output reg [S-1:0] slot_open;  // new-session packet not yet in the session table
  output reg [S-1:0] slot_calc;  // new-session packet whose first is not yet known
  output reg [S-1:0] slot_after;  // new-session packet decided after its channel started
  input wire [S-1:0] slot_started;  // the channel of the register is started
  output reg [S*HFH_CH_W-1:0] slot_channel;
  output reg [S*HFH_SEQ_W-1:0] slot_first;
  output reg [S*3-1:0] slot_top;
  input wire [S-1:0] slot_offer_set;  // its first is at or before E

  // OFFERS FROM THE SLOTS
  output wire offer_valid;
  output wire [SRC_W-1:0] offer_slot;
  output wire [H_W-1:0] offer_handle;
  output wire [HFH_CH_W-1:0] offer_channel;
  output wire [HFH_SEQ_W-1:0] offer_first;
  output wire [HFH_SEQ_W-1:0] offer_end;
  output wire [HFH_CNT_W-1:0] offer_count;
  output wire [HFH_PLEN_W-1:0] offer_plen;
  output wire [HFH_POFF_W-1:0] offer_poff;
  output wire [HFH_MOFF_W-1:0] offer_moff;
  output wire [3:0] offer_lenfmt;
  output wire [3:0] offer_seqw;
  output wire [HFH_TS_W-1:0] offer_time;
  output wire [2:0] offer_flags;
  output wire offer_res;  // check of the offered packet known now
  output wire offer_bad;  // known, and it failed
  input wire offer_taken;  // the offer engine took the offer this cycle
  input wire grant_valid;
  input wire [SRC_W-1:0] grant_slot;
  input wire [HFH_ACT_W-1:0] grant_action;
  input wire [H_W-1:0] grant_winner;
  input wire grant_lost;  // answered SHADOW after its store failure, reported at the grant

  // WAKE-UPS, PLACEMENTS AND FREES
  output reg wake_valid;
  output reg [HFH_CH_W-1:0] wake_channel;
  output wire place_valid;
  input wire place_ready;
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
  output wire [2:0] place_flags;
  output wire place_shadow;  // the request goes to the shadow table
  output wire place_new;  // a packet of a new session
  output wire place_after;
  output wire [H_W-1:0] place_winner;
  output wire place_report;  // a shadow or former shadow not yet reported lost
  input wire shadow_ready;
  output wire free_valid;
  input wire free_ready;
  output wire [H_W-1:0] free_handle;

  // SLOT STATE
  reg [S-1:0] live_q;
  reg [S*KIND_W-1:0] kind_q;
  reg [S-1:0] res_q;  // check known
  reg [S-1:0] bad_q;
  reg [S-1:0] admit_q;  // direct packet: admission reported
  reg [S-1:0] divert_q;
  reg [S-1:0] calc_q;  // first and end are being computed
  reg [S-1:0] offer_q;  // first at or before E
  reg [S-1:0] reoffer_q;  // a wake-up found it at or before E while its offer was out
  reg [S-1:0] stored_q;  // handle already returned through the free queue
  reg [S-1:0] new_q;  // held with the new-session flag
  reg [S-1:0] after_q;  // decided after the start of its channel's session
  reg [S-1:0] former_q;  // a shadow whose winner failed
  reg [S-1:0] first_held_q;  // held as the first packet of a promotion
  reg [S-1:0] reported_q;  // reported lost
  reg [S*H_W-1:0] handle_q;
  reg [S*HFH_CH_W-1:0] channel_q;
  reg [S*HFH_SEQ_W-1:0] seq_q;
  reg [S*HFH_SKIP_W-1:0] skip_q;
  reg [S*HFH_CNT_W-1:0] count_q;
  reg [S*HFH_SEQ_W-1:0] first_q;
  reg [S*HFH_SEQ_W-1:0] end_q;
  reg [S*HFH_CNT_W-1:0] index_q;
  reg [S*HFH_PLEN_W-1:0] plen_q;
  reg [S*HFH_POFF_W-1:0] poff_q;
  reg [S*HFH_MOFF_W-1:0] moff_q;
  reg [S*4-1:0] lenfmt_q;
  reg [S*4-1:0] seqw_q;
  reg [S*HFH_TS_W-1:0] time_q;
  reg [S*3-1:0] flags_q;
  reg [S*H_W-1:0] winner_q;

  // WIDTH
  // Every slot's width is worked out once, so no function is shared between processes.
  reg [S*3-1:0] top_w;
  reg [S*HFH_SEQ_W-1:0] mask_w;

  always @* begin : b_width
    integer g;
    reg [3:0] seqw;

    for (g = 0; g < S; g = g + 1) begin
      seqw = seqw_q[g*4+:4];
      top_w[g*3+:3] = (seqw == 4'd0 || seqw > 4'd8) ? 3'd7 : seqw[2:0] - 3'd1;
      mask_w[g*HFH_SEQ_W+:HFH_SEQ_W] = {HFH_SEQ_W{1'b1}} >> {3'd7 - top_w[g*3+:3], 3'b000};
    end
  end

  // OUTCOMES
  // A slot is settled when nothing more can arrive for it. It then asks to be placed or
  // freed, and it is cleared when that request is taken.
  reg [S-1:0] want_place;
  reg [S-1:0] want_free;
  reg [S-1:0] want_drop;  // cleared without a request
  reg [S-1:0] winner_good;
  reg [S-1:0] winner_bad;
  reg [S-1:0] dec_winner_good;  // a new shadow's winner resolves in its decision cycle
  reg [S-1:0] dec_winner_bad;
  reg grant_winner_good;  // an offer's winner resolves in the cycle its grant arrives here
  reg grant_winner_bad;

  always @* begin : b_outcome
    integer g;
    integer r;

    grant_winner_good = 1'b0;
    grant_winner_bad  = 1'b0;
    for (r = 0; r < S; r = r + 1) begin
      if (res_valid[r] && res_handle[r*H_W+:H_W] == grant_winner) begin
        grant_winner_good = ~res_bad[r];
        grant_winner_bad  = res_bad[r];
      end
    end

    for (g = 0; g < S; g = g + 1) begin
      winner_good[g] = 1'b0;
      winner_bad[g] = 1'b0;
      dec_winner_good[g] = 1'b0;
      dec_winner_bad[g] = 1'b0;
      for (r = 0; r < S; r = r + 1) begin
        if (res_valid[r] && res_handle[r*H_W+:H_W] == winner_q[g*H_W+:H_W]) begin
          winner_good[g] = ~res_bad[r];
          winner_bad[g]  = res_bad[r];
        end
        if (res_valid[r] && res_handle[r*H_W+:H_W] == dec_winner[g*H_W+:H_W]) begin
          dec_winner_good[g] = ~res_bad[r];
          dec_winner_bad[g]  = res_bad[r];
        end
      end
      want_place[g] = 1'b0;
      want_free[g]  = 1'b0;
      want_drop[g]  = 1'b0;
      if (live_q[g] && !calc_q[g] && res_q[g] && !(offer_valid && offer_slot == g[SRC_W-1:0])) begin
        case (kind_q[g*KIND_W+:KIND_W])
          KIND_HELD, KIND_SHADOW: begin
            // A shadow whose check passed while its winner is pending is kept in the shadow
            // table. When the table is full it is placed as a held packet, and its offers are
            // answered SHADOW until the winner's check.
            want_place[g] = ~bad_q[g];
            want_free[g]  = bad_q[g];
          end
          KIND_DIRECT: begin
            if (admit_q[g]) begin
              want_place[g] = divert_q[g] && !bad_q[g];
              want_free[g]  = (divert_q[g] && bad_q[g]) || (!divert_q[g] && !stored_q[g]);
              want_drop[g]  = !divert_q[g] && stored_q[g];
            end
          end
          default: begin
            want_drop[g] = 1'b1;
          end
        endcase
      end
    end
  end

  // STORE FAILURES
  // A shadow or former shadow is reported once, unless it is already marked for freeing. A
  // held first packet is reported and withholds its channel as a former shadow does,
  // because its promotion waits for its grant.
  reg [S-1:0] shadowish;
  reg [S-1:0] lost_now;
  reg [S-1:0] good_now;

  always @* begin : b_lost
    integer g;

    for (g = 0; g < S; g = g + 1) begin
      shadowish[g] = kind_q[g*KIND_W+:KIND_W] == KIND_SHADOW ||
          (kind_q[g*KIND_W+:KIND_W] == KIND_HELD && (former_q[g] || first_held_q[g]));
      good_now[g] = res_valid[g] && !res_bad[g] && res_handle[g*H_W+:H_W] == handle_q[g*H_W+:H_W];
      lost_now[g] = st_done_valid && !st_done_ok && live_q[g] && shadowish[g] &&
          !reported_q[g] && handle_q[g*H_W+:H_W] == st_done_handle && !(res_q[g] && bad_q[g]) &&
          !(res_valid[g] && res_bad[g] && res_handle[g*H_W+:H_W] == handle_q[g*H_W+:H_W]) &&
          !(kind_q[g*KIND_W+:KIND_W] == KIND_SHADOW && winner_good[g]) &&
          !(chan_clear_valid && channel_q[g*HFH_CH_W+:HFH_CH_W] == chan_clear_channel);
      slot_withhold[g] = live_q[g] && shadowish[g] && !reported_q[g] && !new_q[g] &&
          !(res_q[g] && bad_q[g]) &&
          ((res_q[g] && !bad_q[g]) || good_now[g]);
    end
  end

  assign lost_match = |lost_now;

  always @* begin : b_lost_channel
    integer g;

    lost_channel = {HFH_CH_W{1'b0}};
    for (g = 0; g < S; g = g + 1) begin
      if (lost_now[g]) begin
        lost_channel = channel_q[g*HFH_CH_W+:HFH_CH_W];
      end
    end
  end

  // REQUESTS
  // A direct packet's free goes out at its admission, before its check. A direct packet
  // that is still in its register at the next kept decision moves to the admission queue,
  // with its report when it has one, and its own request is dropped in that cycle.
  reg  [S-1:0] early_free;
  reg  [S-1:0] slot_shadow;
  reg  [S-1:0] slot_pending;  // direct packet not yet placed or freed
  reg  [S-1:0] queue_push;
  reg  [S-1:0] queue_push_bad;
  reg  [S-1:0] queue_wait_next;
  reg  [S-1:0] request_place;
  reg  [S-1:0] request_free;
  reg  [S-1:0] request_early;
  wire [S-1:0] queue_queued;
  wire [S-1:0] place_taken;
  wire [S-1:0] free_taken;

  always @* begin : b_requests
    integer g;

    for (g = 0; g < S; g = g + 1) begin
      early_free[g] = live_q[g] && kind_q[g*KIND_W+:KIND_W] == KIND_DIRECT && admit_q[g] &&
          !divert_q[g] && !stored_q[g];
      slot_shadow[g] = kind_q[g*KIND_W+:KIND_W] == KIND_SHADOW;
      slot_pending[g] = live_q[g] && kind_q[g*KIND_W+:KIND_W] == KIND_DIRECT && !stored_q[g];
      queue_push[g] = dec_valid[g] && dec_action[g*HFH_ACT_W+:HFH_ACT_W] != HFH_ACT_DISCARD &&
          slot_pending[g];
      queue_push_bad[g] = (res_q[g] && bad_q[g]) ||
          (res_valid[g] && res_handle[g*H_W+:H_W] == handle_q[g*H_W+:H_W] && res_bad[g]);
      if (dec_valid[g] && dec_action[g*HFH_ACT_W+:HFH_ACT_W] != HFH_ACT_DISCARD) begin
        queue_wait_next[g] = dec_action[g*HFH_ACT_W+:HFH_ACT_W] == HFH_ACT_DIRECT;
      end else begin
        queue_wait_next[g] = slot_pending[g];
      end
      request_place[g] = want_place[g] && !queue_push[g];
      request_free[g]  = want_free[g] && !queue_push[g];
      request_early[g] = early_free[g] && !queue_push[g];
    end
  end

  hfh_hold_requests u_requests (
      .clk                (clk),
      .rst_n              (rst_n),
      .clear              (clear),
      .want_place         (request_place),
      .want_free          (request_free),
      .early_free         (request_early),
      .slot_shadow        (slot_shadow),
      .slot_new           (new_q),
      .slot_after         (after_q),
      .slot_divert        (divert_q),
      .slot_handle        (handle_q),
      .slot_channel       (channel_q),
      .slot_first         (first_q),
      .slot_end           (end_q),
      .slot_count         (count_q),
      .slot_index         (index_q),
      .slot_top           (top_w),
      .slot_plen          (plen_q),
      .slot_poff          (poff_q),
      .slot_moff          (moff_q),
      .slot_lenfmt        (lenfmt_q),
      .slot_seqw          (seqw_q),
      .slot_time          (time_q),
      .slot_flags         (flags_q),
      .slot_winner        (winner_q),
      .slot_report        (shadowish & ~reported_q & ~lost_now),
      .queue_push         (queue_push),
      .queue_push_bad     (queue_push_bad),
      .queue_push_reported(admit_q),
      .queue_wait_next    (queue_wait_next),
      .admit_valid        (admit_valid),
      .admit_divert       (admit_divert),
      .admit_index        (admit_index),
      .queue_queued       (queue_queued),
      .queue_kept         (queue_kept),
      .queue_kept_channel (queue_kept_channel),
      .withhold           (withhold),
      .place_taken        (place_taken),
      .free_taken         (free_taken),
      .place_valid        (place_valid),
      .place_ready        (place_ready),
      .place_handle       (place_handle),
      .place_channel      (place_channel),
      .place_first        (place_first),
      .place_index        (place_index),
      .place_end          (place_end),
      .place_count        (place_count),
      .place_top          (place_top),
      .place_plen         (place_plen),
      .place_poff         (place_poff),
      .place_moff         (place_moff),
      .place_lenfmt       (place_lenfmt),
      .place_seqw         (place_seqw),
      .place_time         (place_time),
      .place_flags        (place_flags),
      .place_shadow       (place_shadow),
      .place_new          (place_new),
      .place_after        (place_after),
      .place_winner       (place_winner),
      .place_report       (place_report),
      .shadow_ready       (shadow_ready),
      .free_valid         (free_valid),
      .free_ready         (free_ready),
      .free_handle        (free_handle)
  );

  // OFFERS
  reg [S-1:0] offer_eligible;

  always @* begin : b_offer_eligible
    integer g;

    for (g = 0; g < S; g = g + 1) begin
      offer_eligible[g] = offer_q[g] && live_q[g] && !calc_q[g] && !res_q[g] && !new_q[g] &&
          kind_q[g*KIND_W+:KIND_W] == KIND_HELD;
    end
  end

  hfh_hold_slot_offer u_offer (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (clear),
      .eligible     (offer_eligible),
      .slot_res     (res_q),
      .slot_bad     (bad_q),
      .slot_handle  (handle_q),
      .slot_channel (channel_q),
      .slot_first   (first_q),
      .slot_end     (end_q),
      .slot_count   (count_q),
      .slot_plen    (plen_q),
      .slot_poff    (poff_q),
      .slot_moff    (moff_q),
      .slot_lenfmt  (lenfmt_q),
      .slot_seqw    (seqw_q),
      .slot_time    (time_q),
      .slot_flags   (flags_q),
      .res_valid    (res_valid),
      .res_bad      (res_bad),
      .res_handle   (res_handle),
      .offer_valid  (offer_valid),
      .offer_slot   (offer_slot),
      .offer_handle (offer_handle),
      .offer_channel(offer_channel),
      .offer_first  (offer_first),
      .offer_end    (offer_end),
      .offer_count  (offer_count),
      .offer_plen   (offer_plen),
      .offer_poff   (offer_poff),
      .offer_moff   (offer_moff),
      .offer_lenfmt (offer_lenfmt),
      .offer_seqw   (offer_seqw),
      .offer_time   (offer_time),
      .offer_flags  (offer_flags),
      .offer_res    (offer_res),
      .offer_bad    (offer_bad),
      .offer_taken  (offer_taken),
      .grant_valid  (grant_valid)
  );

  // NEXT STATE
  always @(posedge clk or negedge rst_n) begin : b_state
    integer g;
    reg [HFH_SEQ_W-1:0] base;
    reg [HFH_SEQ_W-1:0] mask;

    if (!rst_n) begin
      live_q <= {S{1'b0}};
      kind_q <= {(S * KIND_W) {1'b0}};
      res_q <= {S{1'b0}};
      bad_q <= {S{1'b0}};
      admit_q <= {S{1'b0}};
      divert_q <= {S{1'b0}};
      calc_q <= {S{1'b0}};
      offer_q <= {S{1'b0}};
      reoffer_q <= {S{1'b0}};
      stored_q <= {S{1'b0}};
      new_q <= {S{1'b0}};
      after_q <= {S{1'b0}};
      former_q <= {S{1'b0}};
      first_held_q <= {S{1'b0}};
      reported_q <= {S{1'b0}};
      wake_valid <= 1'b0;
    end else if (clear) begin
      live_q <= {S{1'b0}};
      res_q <= {S{1'b0}};
      admit_q <= {S{1'b0}};
      divert_q <= {S{1'b0}};
      calc_q <= {S{1'b0}};
      offer_q <= {S{1'b0}};
      reoffer_q <= {S{1'b0}};
      stored_q <= {S{1'b0}};
      new_q <= {S{1'b0}};
      after_q <= {S{1'b0}};
      former_q <= {S{1'b0}};
      first_held_q <= {S{1'b0}};
      reported_q <= {S{1'b0}};
      wake_valid <= 1'b0;
    end else begin
      wake_valid <= 1'b0;
      after_q <= after_q & slot_started;
      for (g = 0; g < S; g = g + 1) begin
        mask = mask_w[g*HFH_SEQ_W+:HFH_SEQ_W];

        // FIRST AND END
        if (calc_q[g]) begin
          base = seq_q[g*HFH_SEQ_W+:HFH_SEQ_W] -
              {{(HFH_SEQ_W - HFH_SKIP_W) {1'b0}}, skip_q[g*HFH_SKIP_W+:HFH_SKIP_W]};
          first_q[g*HFH_SEQ_W+:HFH_SEQ_W] <= base & mask;
          end_q[g*HFH_SEQ_W+:HFH_SEQ_W] <= (seq_q[g*HFH_SEQ_W+:HFH_SEQ_W] -
              {{(HFH_SEQ_W - HFH_SKIP_W) {1'b0}}, skip_q[g*HFH_SKIP_W+:HFH_SKIP_W]} +
              {{(HFH_SEQ_W - HFH_CNT_W) {1'b0}}, count_q[g*HFH_CNT_W+:HFH_CNT_W]}) & mask;
          calc_q[g] <= 1'b0;
          if (kind_q[g*KIND_W+:KIND_W] == KIND_HELD) begin
            wake_valid   <= 1'b1;
            wake_channel <= channel_q[g*HFH_CH_W+:HFH_CH_W];
          end
        end

        // CHECKS
        // A packet already marked for freeing (winner passed, channel reset, discarded)
        // stays marked whatever its own check says.
        if (res_valid[g] && live_q[g] && res_handle[g*H_W+:H_W] == handle_q[g*H_W+:H_W]) begin
          res_q[g] <= 1'b1;
          bad_q[g] <= res_bad[g] | (res_q[g] & bad_q[g]);
          if (kind_q[g*KIND_W+:KIND_W] == KIND_RELEASED) begin
            live_q[g] <= 1'b0;
          end
        end

        // PENDING WINNER RESOLVED
        if (live_q[g] && kind_q[g*KIND_W+:KIND_W] == KIND_SHADOW) begin
          if (winner_good[g]) begin
            res_q[g] <= 1'b1;
            bad_q[g] <= 1'b1;
          end else if (winner_bad[g]) begin
            kind_q[g*KIND_W+:KIND_W] <= KIND_HELD;
            former_q[g] <= 1'b1;
          end
        end

        // STORE FAILURE REPORTED
        if (lost_now[g] || (grant_valid && grant_slot == g[SRC_W-1:0] &&
                            grant_action == HFH_ACT_SHADOW && grant_lost)) begin
          reported_q[g] <= 1'b1;
        end

        // ADMISSION
        if (admit_valid[g] && !queue_queued[g] && live_q[g] &&
            kind_q[g*KIND_W+:KIND_W] == KIND_DIRECT) begin
          admit_q[g] <= 1'b1;
          divert_q[g] <= admit_divert[g];
          index_q[g*HFH_CNT_W+:HFH_CNT_W] <= admit_index[g*HFH_CNT_W+:HFH_CNT_W];
        end

        // REQUESTS TAKEN
        if (free_taken[g] && early_free[g]) begin
          stored_q[g] <= 1'b1;
        end else if ((free_taken[g] && want_free[g]) || place_taken[g] || want_drop[g]) begin
          live_q[g] <= 1'b0;
        end

        // GRANTS OF SLOT OFFERS
        // The wake-up that a HOLD answer waits for may come while the offer is out, so a
        // wake-up seen then offers the packet again.
        if (offer_valid && offer_slot == g[SRC_W-1:0] && slot_offer_set[g]) begin
          reoffer_q[g] <= 1'b1;
        end
        if (grant_valid && grant_slot == g[SRC_W-1:0]) begin
          offer_q[g] <= grant_action == HFH_ACT_HOLD && reoffer_q[g];
          reoffer_q[g] <= 1'b0;
          case (grant_action)
            HFH_ACT_DIRECT:
            kind_q[g*KIND_W+:KIND_W] <= KIND_RELEASED;  // dropped if its check is known
            HFH_ACT_SHADOW: begin
              // The grant comes here a cycle after the arbiter sends it, and the winner's
              // check can be reported in this cycle. It then settles the shadow at once.
              kind_q[g*KIND_W+:KIND_W] <= grant_winner_bad ? KIND_HELD : KIND_SHADOW;
              former_q[g] <= grant_winner_bad;
              if (grant_winner_good) begin
                res_q[g] <= 1'b1;
                bad_q[g] <= 1'b1;
              end
            end
            HFH_ACT_DISCARD: begin
              res_q[g] <= 1'b1;
              bad_q[g] <= 1'b1;
            end
            default: ;
          endcase
        end
        if (slot_offer_set[g]) begin
          offer_q[g] <= 1'b1;
        end

        // CHANNEL RESET
        if (chan_clear_valid && live_q[g] && channel_q[g*HFH_CH_W+:HFH_CH_W] == chan_clear_channel &&
            (kind_q[g*KIND_W+:KIND_W] == KIND_HELD || kind_q[g*KIND_W+:KIND_W] == KIND_SHADOW)) begin
          res_q[g] <= 1'b1;
          bad_q[g] <= 1'b1;
          kind_q[g*KIND_W+:KIND_W] <= KIND_HELD;
        end

        // NEW DECISION
        if (dec_valid[g] && dec_action[g*HFH_ACT_W+:HFH_ACT_W] != HFH_ACT_DISCARD) begin
          live_q[g] <= 1'b1;
          res_q[g] <= 1'b0;
          bad_q[g] <= 1'b0;
          admit_q[g] <= 1'b0;
          divert_q[g] <= 1'b0;
          calc_q[g] <= 1'b1;
          offer_q[g] <= 1'b0;
          reoffer_q[g] <= 1'b0;
          stored_q[g] <= 1'b0;
          new_q[g] <= dec_action[g*HFH_ACT_W+:HFH_ACT_W] == HFH_ACT_HOLD && dec_flags[g*3+1];
          after_q[g] <= dec_after[g];
          former_q[g] <= dec_action[g*HFH_ACT_W+:HFH_ACT_W] == HFH_ACT_SHADOW && dec_winner_bad[g];
          first_held_q[g] <= dec_action[g*HFH_ACT_W+:HFH_ACT_W] == HFH_ACT_HOLD && dec_first[g];
          reported_q[g] <= 1'b0;
          case (dec_action[g*HFH_ACT_W+:HFH_ACT_W])
            HFH_ACT_HOLD: kind_q[g*KIND_W+:KIND_W] <= KIND_HELD;
            HFH_ACT_SHADOW: begin
              // A winner that resolves in the decision cycle settles the shadow at once:
              // freed after a good check, held after a bad one.
              kind_q[g*KIND_W+:KIND_W] <= dec_winner_bad[g] ? KIND_HELD : KIND_SHADOW;
              res_q[g] <= dec_winner_good[g];
              bad_q[g] <= dec_winner_good[g];
            end
            default: kind_q[g*KIND_W+:KIND_W] <= KIND_DIRECT;
          endcase
        end
      end
    end
  end

  // FIELDS
  always @(posedge clk) begin : b_fields
    integer g;

    for (g = 0; g < S; g = g + 1) begin
      if (dec_valid[g] && dec_action[g*HFH_ACT_W+:HFH_ACT_W] != HFH_ACT_DISCARD) begin
        handle_q[g*H_W+:H_W] <= dec_handle[g*H_W+:H_W];
        channel_q[g*HFH_CH_W+:HFH_CH_W] <= dec_channel[g*HFH_CH_W+:HFH_CH_W];
        seq_q[g*HFH_SEQ_W+:HFH_SEQ_W] <= dec_seq[g*HFH_SEQ_W+:HFH_SEQ_W];
        skip_q[g*HFH_SKIP_W+:HFH_SKIP_W] <= dec_skip[g*HFH_SKIP_W+:HFH_SKIP_W];
        count_q[g*HFH_CNT_W+:HFH_CNT_W] <= dec_count[g*HFH_CNT_W+:HFH_CNT_W];
        plen_q[g*HFH_PLEN_W+:HFH_PLEN_W] <= dec_plen[g*HFH_PLEN_W+:HFH_PLEN_W];
        poff_q[g*HFH_POFF_W+:HFH_POFF_W] <= dec_poff[g*HFH_POFF_W+:HFH_POFF_W];
        moff_q[g*HFH_MOFF_W+:HFH_MOFF_W] <= dec_moff[g*HFH_MOFF_W+:HFH_MOFF_W];
        lenfmt_q[g*4+:4] <= dec_lenfmt[g*4+:4];
        seqw_q[g*4+:4] <= dec_seqw[g*4+:4];
        time_q[g*HFH_TS_W+:HFH_TS_W] <= dec_time[g*HFH_TS_W+:HFH_TS_W];
        flags_q[g*3+:3] <= dec_flags[g*3+:3];
        winner_q[g*H_W+:H_W] <= dec_winner[g*H_W+:H_W];
      end
      if (grant_valid && grant_slot == g[SRC_W-1:0] && grant_action == HFH_ACT_SHADOW) begin
        winner_q[g*H_W+:H_W] <= grant_winner;
      end
    end
  end

  // EXPORT
  always @* begin : b_export
    integer g;

    for (g = 0; g < S; g = g + 1) begin
      slot_valid[g] = live_q[g] && !calc_q[g] && !res_q[g] && !new_q[g] &&
          kind_q[g*KIND_W+:KIND_W] == KIND_HELD;
      slot_open[g] = live_q[g] && !calc_q[g] && !(res_q[g] && bad_q[g]) && new_q[g] &&
          kind_q[g*KIND_W+:KIND_W] == KIND_HELD;
      slot_calc[g] = live_q[g] && calc_q[g] && new_q[g];
      slot_after[g] = after_q[g];
      slot_kept[g] = live_q[g] && !(res_q[g] && bad_q[g]) && !new_q[g] &&
          (kind_q[g*KIND_W+:KIND_W] == KIND_HELD || kind_q[g*KIND_W+:KIND_W] == KIND_SHADOW ||
           (kind_q[g*KIND_W+:KIND_W] == KIND_DIRECT && admit_q[g] && divert_q[g]));
      slot_channel[g*HFH_CH_W+:HFH_CH_W] = channel_q[g*HFH_CH_W+:HFH_CH_W];
      slot_first[g*HFH_SEQ_W+:HFH_SEQ_W] = first_q[g*HFH_SEQ_W+:HFH_SEQ_W];
      slot_top[g*3+:3] = top_w[g*3+:3];
    end
  end

endmodule
