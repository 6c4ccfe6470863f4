// Hold unit: the page store and the ordering of held packets per channel.

module hfh_hold (
    clk,
    rst_n,
    clear,
    src_beat_valid,
    src_beat_data,
    src_beat_keep,
    src_beat_first,
    src_beat_last,
    fix_beat_ready,
    arb_dec_valid,
    arb_dec_action,
    arb_dec_handle,
    arb_dec_channel,
    arb_dec_seq,
    arb_dec_skip,
    arb_dec_count,
    arb_dec_plen,
    arb_dec_poff,
    arb_dec_moff,
    arb_dec_lenfmt,
    arb_dec_seqw,
    arb_dec_time,
    arb_dec_flags,
    arb_dec_winner,
    arb_dec_first,
    fix_dec_valid,
    fix_dec_action,
    fix_dec_handle,
    fix_dec_channel,
    fix_dec_seq,
    fix_dec_skip,
    fix_dec_count,
    fix_dec_plen,
    fix_dec_poff,
    fix_dec_moff,
    fix_dec_lenfmt,
    fix_dec_seqw,
    fix_dec_time,
    fix_dec_flags,
    fix_dec_winner,
    arb_res_valid,
    arb_res_bad,
    arb_res_handle,
    hold_hdl_valid,
    hold_hdl_handle,
    hold_cand_valid,
    hold_cand_ready,
    hold_cand_release,
    hold_cand_channel,
    hold_cand_handle,
    hold_cand_seq,
    hold_cand_count,
    hold_cand_index,
    hold_cand_good,
    hold_cand_start,
    hold_cand_recovered,
    arb_grant_valid,
    arb_grant_action,
    arb_grant_handle,
    arb_grant_seq,
    arb_grant_skip,
    arb_grant_flags,
    arb_grant_winner,
    hold_exp_channel,
    arb_exp_value,
    arb_wake,
    arb_chan_clear_valid,
    arb_chan_clear_channel,
    hold_chan_busy,
    msg_admit_valid,
    msg_admit_divert,
    msg_admit_index,
    msg_admit_channel,
    hold_beat_valid,
    hold_beat_ready,
    hold_beat_data,
    hold_beat_keep,
    hold_beat_first,
    hold_beat_last,
    hold_dec_valid,
    hold_dec_action,
    hold_dec_channel,
    hold_dec_seq,
    hold_dec_skip,
    hold_dec_count,
    hold_dec_plen,
    hold_dec_poff,
    hold_dec_moff,
    hold_dec_lenfmt,
    hold_dec_seqw,
    hold_dec_time,
    hold_dec_flags,
    hold_chk_valid,
    hold_chk_bad,
    hold_chk_channel,
    hold_chk_first,
    hold_chk_end,
    hold_chk_time,
    sus_wr_valid,
    sus_wr_ready,
    sus_wr_row,
    sus_wr_data,
    sus_wr_last,
    sus_done_valid,
    sus_done_row,
    sus_done_ok,
    sus_free_valid,
    sus_free_row,
    sus_rd_valid,
    sus_rd_ready,
    sus_rd_row,
    sus_rd_word,
    sus_rsp_valid,
    sus_rsp_data,
    hold_free_words,
    rng_valid,
    rng_kind,
    rng_channel,
    rng_slot,
    rng_first,
    rng_end,
    rng_force_valid,
    rng_force_channel,
    rng_force_keep,
    gap_rel_valid,
    gap_rel_ready,
    gap_rel_channel,
    gap_rel_slot,
    gap_rel_reason,
    hold_event,
    hold_drop_event,
    hold_shadow_lost_valid,
    hold_shadow_lost_handle,
    hold_shadow_lost_channel
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hfh_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Channels kept in state; smaller only for formal runs
  parameter integer CHANNELS = HFH_CHANNELS;

  localparam L = HFH_LINES;
  localparam S = HFH_SOURCES;
  localparam H_W = HFH_HANDLE_W;
  localparam K = HFH_SEGMENTS;
  localparam SRC_W = 3;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire [HFH_SOURCES-1:0] src_beat_valid;
  input wire [HFH_SOURCES*HFH_DATA_W-1:0] src_beat_data;
  input wire [HFH_SOURCES*HFH_KEEP_W-1:0] src_beat_keep;
  input wire [HFH_SOURCES-1:0] src_beat_first;
  input wire [HFH_SOURCES-1:0] src_beat_last;
  output wire fix_beat_ready;
  input wire [L-1:0] arb_dec_valid;
  input wire [L*HFH_ACT_W-1:0] arb_dec_action;
  input wire [L*H_W-1:0] arb_dec_handle;
  input wire [L*HFH_CH_W-1:0] arb_dec_channel;
  input wire [L*HFH_SEQ_W-1:0] arb_dec_seq;
  input wire [L*HFH_SKIP_W-1:0] arb_dec_skip;
  input wire [L*HFH_CNT_W-1:0] arb_dec_count;
  input wire [L*HFH_PLEN_W-1:0] arb_dec_plen;
  input wire [L*HFH_POFF_W-1:0] arb_dec_poff;
  input wire [L*HFH_MOFF_W-1:0] arb_dec_moff;
  input wire [L*4-1:0] arb_dec_lenfmt;
  input wire [L*4-1:0] arb_dec_seqw;
  input wire [L*HFH_TS_W-1:0] arb_dec_time;
  input wire [L*3-1:0] arb_dec_flags;
  input wire [L*H_W-1:0] arb_dec_winner;
  input wire [L-1:0] arb_dec_first;  // HOLD of a first packet after a reset
  input wire fix_dec_valid;
  input wire [HFH_ACT_W-1:0] fix_dec_action;
  input wire [H_W-1:0] fix_dec_handle;
  input wire [HFH_CH_W-1:0] fix_dec_channel;
  input wire [HFH_SEQ_W-1:0] fix_dec_seq;
  input wire [HFH_SKIP_W-1:0] fix_dec_skip;
  input wire [HFH_CNT_W-1:0] fix_dec_count;
  input wire [HFH_PLEN_W-1:0] fix_dec_plen;
  input wire [HFH_POFF_W-1:0] fix_dec_poff;
  input wire [HFH_MOFF_W-1:0] fix_dec_moff;
  input wire [3:0] fix_dec_lenfmt;
  input wire [3:0] fix_dec_seqw;
  input wire [HFH_TS_W-1:0] fix_dec_time;
  input wire [2:0] fix_dec_flags;
  input wire [H_W-1:0] fix_dec_winner;
  input wire [HFH_SOURCES-1:0] arb_res_valid;
  input wire [HFH_SOURCES-1:0] arb_res_bad;
  input wire [HFH_SOURCES*H_W-1:0] arb_res_handle;
  output wire [HFH_SOURCES-1:0] hold_hdl_valid;
  output wire [HFH_SOURCES*H_W-1:0] hold_hdl_handle;
  output wire hold_cand_valid;
  input wire hold_cand_ready;
  output wire hold_cand_release;
  output wire [HFH_CH_W-1:0] hold_cand_channel;
  output wire [H_W-1:0] hold_cand_handle;
  output wire [HFH_SEQ_W-1:0] hold_cand_seq;
  output wire [HFH_CNT_W-1:0] hold_cand_count;
  output wire [HFH_CNT_W-1:0] hold_cand_index;
  output wire hold_cand_good;
  output wire hold_cand_start;
  output wire hold_cand_recovered;
  input wire arb_grant_valid;
  input wire [HFH_ACT_W-1:0] arb_grant_action;
  input wire [H_W-1:0] arb_grant_handle;
  input wire [HFH_SEQ_W-1:0] arb_grant_seq;
  input wire [HFH_SKIP_W-1:0] arb_grant_skip;
  input wire [2:0] arb_grant_flags;
  input wire [H_W-1:0] arb_grant_winner;
  output wire [HFH_CH_W-1:0] hold_exp_channel;
  input wire [HFH_SEQ_W-1:0] arb_exp_value;
  input wire [HFH_CHANNELS-1:0] arb_wake;
  input wire arb_chan_clear_valid;
  input wire [HFH_CH_W-1:0] arb_chan_clear_channel;
  output wire [HFH_CHANNELS-1:0] hold_chan_busy;
  input wire [HFH_LANES-1:0] msg_admit_valid;
  input wire [HFH_LANES-1:0] msg_admit_divert;
  input wire [HFH_LANES*HFH_CNT_W-1:0] msg_admit_index;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [HFH_LANES*HFH_CH_W-1:0] msg_admit_channel;  // read by the bound checker
  /* verilator lint_on UNUSEDSIGNAL */
  output wire hold_beat_valid;
  input wire hold_beat_ready;
  output wire [HFH_DATA_W-1:0] hold_beat_data;
  output wire [HFH_KEEP_W-1:0] hold_beat_keep;
  output wire hold_beat_first;
  output wire hold_beat_last;
  output wire hold_dec_valid;
  output wire [HFH_ACT_W-1:0] hold_dec_action;
  output wire [HFH_CH_W-1:0] hold_dec_channel;
  output wire [HFH_SEQ_W-1:0] hold_dec_seq;
  output wire [HFH_SKIP_W-1:0] hold_dec_skip;
  output wire [HFH_CNT_W-1:0] hold_dec_count;
  output wire [HFH_PLEN_W-1:0] hold_dec_plen;
  output wire [HFH_POFF_W-1:0] hold_dec_poff;
  output wire [HFH_MOFF_W-1:0] hold_dec_moff;
  output wire [3:0] hold_dec_lenfmt;
  output wire [3:0] hold_dec_seqw;
  output wire [HFH_TS_W-1:0] hold_dec_time;
  output wire [2:0] hold_dec_flags;
  output wire hold_chk_valid;
  output wire hold_chk_bad;
  output wire [HFH_CH_W-1:0] hold_chk_channel;
  output wire [HFH_SEQ_W-1:0] hold_chk_first;
  output wire [HFH_SEQ_W-1:0] hold_chk_end;
  output wire [HFH_TS_W-1:0] hold_chk_time;
  input wire sus_wr_valid;
  output wire sus_wr_ready;
  input wire [HFH_SUS_ROW_W-1:0] sus_wr_row;
  input wire [HFH_DATA_W-1:0] sus_wr_data;
  input wire sus_wr_last;
  output wire sus_done_valid;
  output wire [HFH_SUS_ROW_W-1:0] sus_done_row;
  output wire sus_done_ok;
  input wire sus_free_valid;
  input wire [HFH_SUS_ROW_W-1:0] sus_free_row;
  input wire sus_rd_valid;
  output wire sus_rd_ready;
  input wire [HFH_SUS_ROW_W-1:0] sus_rd_row;
  input wire [HFH_SUS_WORD_IDX_W-1:0] sus_rd_word;
  output wire sus_rsp_valid;
  output wire [HFH_HOLD_WORD_W-1:0] sus_rsp_data;
  output wire [HFH_HOLD_FREE_W-1:0] hold_free_words;
  output wire rng_valid;
  output wire [HFH_RNG_W-1:0] rng_kind;
  output wire [HFH_CH_W-1:0] rng_channel;
  output wire [HFH_SEG_W-1:0] rng_slot;
  output wire [HFH_SEQ_W-1:0] rng_first;
  output wire [HFH_SEQ_W-1:0] rng_end;
  output wire rng_force_valid;
  output wire [HFH_CH_W-1:0] rng_force_channel;
  output wire rng_force_keep;  // a fifth segment: spare a range that waits for FEC
  input wire gap_rel_valid;
  output wire gap_rel_ready;
  input wire [HFH_CH_W-1:0] gap_rel_channel;
  input wire [HFH_SEG_W-1:0] gap_rel_slot;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [HFH_REL_W-1:0] gap_rel_reason;  // every reason releases the same way
  /* verilator lint_on UNUSEDSIGNAL */
  output wire [HFH_FX_EV_N*HFH_EV_CNT_W-1:0] hold_event;
  output wire hold_drop_event;  // a packet dropped for a fifth segment, counts HOLD_DROP
  output wire hold_shadow_lost_valid;  // a shadow the store could not keep
  output wire [H_W-1:0] hold_shadow_lost_handle;
  output wire [HFH_CH_W-1:0] hold_shadow_lost_channel;

  // SOURCES
  // The fix decision is source 4 on every five-source bus.
  wire [S-1:0] dec_valid = {fix_dec_valid, arb_dec_valid};
  wire [S*HFH_ACT_W-1:0] dec_action = {fix_dec_action, arb_dec_action};
  wire [S*H_W-1:0] dec_handle = {fix_dec_handle, arb_dec_handle};
  wire [S-1:0] dec_keep;
  wire [S-1:0] take_valid;

  genvar gs;
  generate
    for (gs = 0; gs < S; gs = gs + 1) begin : g_keep
      assign dec_keep[gs] = dec_action[gs*HFH_ACT_W+:HFH_ACT_W] != HFH_ACT_DISCARD;
    end
  endgenerate

  assign take_valid = dec_valid & dec_keep;

  // A HOLD with the session flag is a packet of a new session.
  wire [S*3-1:0] dec_flags = {fix_dec_flags, arb_dec_flags};
  wire [S*HFH_CH_W-1:0] dec_channel_all = {fix_dec_channel, arb_dec_channel};
  wire [S-1:0] dec_new;

  generate
    for (gs = 0; gs < S; gs = gs + 1) begin : g_dec_new
      assign dec_new[gs] = dec_action[gs*HFH_ACT_W+:HFH_ACT_W] == HFH_ACT_HOLD && dec_flags[gs*3+1];
    end
  endgenerate

  // STORE
  wire st_done_valid;
  wire [H_W-1:0] st_done_handle;
  wire st_done_ok;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [7:0] st_done_beats;  // read by the bound checker
  /* verilator lint_on UNUSEDSIGNAL */
  wire st_free_valid;
  wire st_free_ready;
  wire [H_W-1:0] st_free_handle;
  wire st_rel_valid;
  wire st_rel_ready;
  wire [H_W-1:0] st_rel_handle;
  wire st_rel_first;

  hfh_hold_store u_store (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (clear),
      .src_beat_valid (src_beat_valid),
      .src_beat_data  (src_beat_data),
      .src_beat_keep  (src_beat_keep),
      .src_beat_first (src_beat_first),
      .src_beat_last  (src_beat_last),
      .fix_beat_ready (fix_beat_ready),
      .src_dec_valid  (dec_valid),
      .src_dec_keep   (dec_keep),
      .src_dec_handle (dec_handle),
      .st_done_valid  (st_done_valid),
      .st_done_handle (st_done_handle),
      .st_done_ok     (st_done_ok),
      .st_done_beats  (st_done_beats),
      .st_free_valid  (st_free_valid),
      .st_free_ready  (st_free_ready),
      .st_free_handle (st_free_handle),
      .st_rel_valid   (st_rel_valid),
      .st_rel_ready   (st_rel_ready),
      .st_rel_handle  (st_rel_handle),
      .st_rel_first   (st_rel_first),
      .hold_beat_valid(hold_beat_valid),
      .hold_beat_ready(hold_beat_ready),
      .hold_beat_data (hold_beat_data),
      .hold_beat_keep (hold_beat_keep),
      .hold_beat_first(hold_beat_first),
      .hold_beat_last (hold_beat_last),
      .sus_wr_valid   (sus_wr_valid),
      .sus_wr_ready   (sus_wr_ready),
      .sus_wr_row     (sus_wr_row),
      .sus_wr_data    (sus_wr_data),
      .sus_wr_last    (sus_wr_last),
      .sus_done_valid (sus_done_valid),
      .sus_done_row   (sus_done_row),
      .sus_done_ok    (sus_done_ok),
      .sus_free_valid (sus_free_valid),
      .sus_free_row   (sus_free_row),
      .sus_rd_valid   (sus_rd_valid),
      .sus_rd_ready   (sus_rd_ready),
      .sus_rd_row     (sus_rd_row),
      .sus_rd_word    (sus_rd_word),
      .sus_rsp_valid  (sus_rsp_valid),
      .sus_rsp_data   (sus_rsp_data),
      .hold_free_words(hold_free_words)
  );

  // HANDLES
  wire free_valid;
  wire free_ready;
  wire [H_W-1:0] free_handle;
  wire [HFH_HANDLES-1:0] handle_failed;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [H_W:0] handles_free;  // read by the bound checker
  /* verilator lint_on UNUSEDSIGNAL */
  wire [S-1:0] hdl_ready;
  wire [S-1:0] admit_withhold;

  // A source whose admission queue could take a fifth packet gets no ready handle.
  assign hold_hdl_valid = hdl_ready & ~admit_withhold;

  hfh_hold_handles u_handles (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (clear),
      .take_valid    (take_valid),
      .take_handle   (dec_handle),
      .hdl_valid     (hdl_ready),
      .hdl_handle    (hold_hdl_handle),
      .free_valid    (free_valid),
      .free_ready    (free_ready),
      .free_handle   (free_handle),
      .st_free_valid (st_free_valid),
      .st_free_ready (st_free_ready),
      .st_free_handle(st_free_handle),
      .st_done_valid (st_done_valid),
      .st_done_handle(st_done_handle),
      .st_done_ok    (st_done_ok),
      .handle_failed (handle_failed),
      .handles_free  (handles_free)
  );

  // SOURCE REGISTERS
  wire [S-1:0] slot_valid;
  wire [S-1:0] slot_kept;
  wire [S-1:0] queue_kept;
  wire [S*HFH_CH_W-1:0] queue_kept_channel;
  wire [S-1:0] slot_open;
  wire [S-1:0] slot_calc;
  wire [S*HFH_CH_W-1:0] slot_channel;
  wire [S*HFH_SEQ_W-1:0] slot_first;
  wire [S*3-1:0] slot_top;
  wire [S-1:0] slot_offer_set;
  wire slots_offer_valid;
  wire [SRC_W-1:0] slots_offer_slot;
  wire [H_W-1:0] slots_offer_handle;
  wire [HFH_CH_W-1:0] slots_offer_channel;
  wire [HFH_SEQ_W-1:0] slots_offer_first;
  wire [HFH_SEQ_W-1:0] slots_offer_end;
  wire [HFH_CNT_W-1:0] slots_offer_count;
  wire [HFH_PLEN_W-1:0] slots_offer_plen;
  wire [HFH_POFF_W-1:0] slots_offer_poff;
  wire [HFH_MOFF_W-1:0] slots_offer_moff;
  wire [3:0] slots_offer_lenfmt;
  wire [3:0] slots_offer_seqw;
  wire [HFH_TS_W-1:0] slots_offer_time;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2:0] slots_offer_flags;  // only the recovered bit is kept
  /* verilator lint_on UNUSEDSIGNAL */
  wire slots_offer_res;
  wire slots_offer_bad;
  wire use_session;  // the start offer of a new session goes to the offer engine
  wire slot_offer_valid;
  wire [SRC_W-1:0] slot_offer_slot;
  wire [H_W-1:0] slot_offer_handle;
  wire [HFH_CH_W-1:0] slot_offer_channel;
  wire [HFH_SEQ_W-1:0] slot_offer_first;
  wire [HFH_SEQ_W-1:0] slot_offer_end;
  wire [HFH_CNT_W-1:0] slot_offer_count;
  wire [HFH_PLEN_W-1:0] slot_offer_plen;
  wire [HFH_POFF_W-1:0] slot_offer_poff;
  wire [HFH_MOFF_W-1:0] slot_offer_moff;
  wire [3:0] slot_offer_lenfmt;
  wire [3:0] slot_offer_seqw;
  wire [HFH_TS_W-1:0] slot_offer_time;
  wire slot_offer_recovered;
  wire slot_offer_res;
  wire slot_offer_bad;
  wire slot_offer_taken;
  wire slot_grant_valid;
  wire [SRC_W-1:0] slot_grant_slot;
  wire [HFH_ACT_W-1:0] slot_grant_action;
  wire [H_W-1:0] slot_grant_winner;
  wire slot_wake_valid;
  wire [HFH_CH_W-1:0] slot_wake_channel;
  wire slot_place_valid;
  wire slot_place_ready;
  wire [H_W-1:0] slot_place_handle;
  wire [HFH_CH_W-1:0] slot_place_channel;
  wire [HFH_SEQ_W-1:0] slot_place_first;
  wire [HFH_CNT_W-1:0] slot_place_index;
  wire [HFH_SEQ_W-1:0] slot_place_end;
  wire [HFH_CNT_W-1:0] slot_place_count;
  wire [2:0] slot_place_top;
  wire [HFH_PLEN_W-1:0] slot_place_plen;
  wire [HFH_POFF_W-1:0] slot_place_poff;
  wire [HFH_MOFF_W-1:0] slot_place_moff;
  wire [3:0] slot_place_lenfmt;
  wire [3:0] slot_place_seqw;
  wire [HFH_TS_W-1:0] slot_place_time;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2:0] slot_place_flags;  // only the recovered bit is kept
  /* verilator lint_on UNUSEDSIGNAL */
  wire slot_place_shadow;
  wire slot_place_new;
  wire slot_place_after;
  wire [S-1:0] slot_after;
  wire [S-1:0] slot_started;
  wire [S-1:0] dec_after;
  wire [H_W-1:0] slot_place_winner;
  wire shadow_push_ready;
  wire slots_offer_taken;
  wire slots_grant_valid;
  wire slot_free_valid;
  wire slot_free_ready;
  wire [H_W-1:0] slot_free_handle;
  wire slot_lost_match;
  wire [HFH_CH_W-1:0] slot_lost_channel;
  wire [S-1:0] slot_withhold;
  wire slot_grant_lost;
  wire slot_place_report;

  hfh_hold_slots u_slots (
      .clk               (clk),
      .rst_n             (rst_n),
      .clear             (clear),
      .dec_valid         (dec_valid),
      .dec_action        (dec_action),
      .dec_handle        (dec_handle),
      .dec_channel       ({fix_dec_channel, arb_dec_channel}),
      .dec_seq           ({fix_dec_seq, arb_dec_seq}),
      .dec_skip          ({fix_dec_skip, arb_dec_skip}),
      .dec_count         ({fix_dec_count, arb_dec_count}),
      .dec_plen          ({fix_dec_plen, arb_dec_plen}),
      .dec_poff          ({fix_dec_poff, arb_dec_poff}),
      .dec_moff          ({fix_dec_moff, arb_dec_moff}),
      .dec_lenfmt        ({fix_dec_lenfmt, arb_dec_lenfmt}),
      .dec_seqw          ({fix_dec_seqw, arb_dec_seqw}),
      .dec_time          ({fix_dec_time, arb_dec_time}),
      .dec_flags         (dec_flags),
      .dec_winner        ({fix_dec_winner, arb_dec_winner}),
      .dec_first         ({1'b0, arb_dec_first}),
      .dec_after         (dec_after),
      .res_valid         (arb_res_valid),
      .res_bad           (arb_res_bad),
      .res_handle        (arb_res_handle),
      .admit_valid       (msg_admit_valid[S-1:0]),
      .admit_divert      (msg_admit_divert[S-1:0]),
      .admit_index       (msg_admit_index[S*HFH_CNT_W-1:0]),
      .chan_clear_valid  (arb_chan_clear_valid),
      .chan_clear_channel(arb_chan_clear_channel),
      .st_done_valid     (st_done_valid),
      .st_done_handle    (st_done_handle),
      .st_done_ok        (st_done_ok),
      .lost_match        (slot_lost_match),
      .lost_channel      (slot_lost_channel),
      .slot_withhold     (slot_withhold),
      .slot_valid        (slot_valid),
      .slot_kept         (slot_kept),
      .queue_kept        (queue_kept),
      .queue_kept_channel(queue_kept_channel),
      .withhold          (admit_withhold),
      .slot_open         (slot_open),
      .slot_calc         (slot_calc),
      .slot_after        (slot_after),
      .slot_started      (slot_started),
      .slot_channel      (slot_channel),
      .slot_first        (slot_first),
      .slot_top          (slot_top),
      .slot_offer_set    (slot_offer_set),
      .offer_valid       (slots_offer_valid),
      .offer_slot        (slots_offer_slot),
      .offer_handle      (slots_offer_handle),
      .offer_channel     (slots_offer_channel),
      .offer_first       (slots_offer_first),
      .offer_end         (slots_offer_end),
      .offer_count       (slots_offer_count),
      .offer_plen        (slots_offer_plen),
      .offer_poff        (slots_offer_poff),
      .offer_moff        (slots_offer_moff),
      .offer_lenfmt      (slots_offer_lenfmt),
      .offer_seqw        (slots_offer_seqw),
      .offer_time        (slots_offer_time),
      .offer_flags       (slots_offer_flags),
      .offer_res         (slots_offer_res),
      .offer_bad         (slots_offer_bad),
      .offer_taken       (slots_offer_taken),
      .grant_valid       (slots_grant_valid),
      .grant_slot        (slot_grant_slot),
      .grant_action      (slot_grant_action),
      .grant_winner      (slot_grant_winner),
      .grant_lost        (slot_grant_lost),
      .wake_valid        (slot_wake_valid),
      .wake_channel      (slot_wake_channel),
      .place_valid       (slot_place_valid),
      .place_ready       (slot_place_ready),
      .place_handle      (slot_place_handle),
      .place_channel     (slot_place_channel),
      .place_first       (slot_place_first),
      .place_index       (slot_place_index),
      .place_end         (slot_place_end),
      .place_count       (slot_place_count),
      .place_top         (slot_place_top),
      .place_plen        (slot_place_plen),
      .place_poff        (slot_place_poff),
      .place_moff        (slot_place_moff),
      .place_lenfmt      (slot_place_lenfmt),
      .place_seqw        (slot_place_seqw),
      .place_time        (slot_place_time),
      .place_flags       (slot_place_flags),
      .place_shadow      (slot_place_shadow),
      .place_new         (slot_place_new),
      .place_after       (slot_place_after),
      .place_winner      (slot_place_winner),
      .place_report      (slot_place_report),
      .shadow_ready      (shadow_push_ready),
      .free_valid        (slot_free_valid),
      .free_ready        (slot_free_ready),
      .free_handle       (slot_free_handle)
  );

  // RELEASES ON THE HOLD LANE
  wire push_valid;
  wire push_ready;
  wire [H_W-1:0] push_handle;
  wire [HFH_CH_W-1:0] push_channel;
  wire push_good;
  wire push_bad;
  wire [HFH_SEQ_W-1:0] push_first;
  wire [HFH_SEQ_W-1:0] push_seq;
  wire [HFH_SKIP_W-1:0] push_skip;
  wire [HFH_CNT_W-1:0] push_count;
  wire [HFH_SEQ_W-1:0] push_end;
  wire [HFH_PLEN_W-1:0] push_plen;
  wire [HFH_POFF_W-1:0] push_poff;
  wire [HFH_MOFF_W-1:0] push_moff;
  wire [3:0] push_lenfmt;
  wire [3:0] push_seqw;
  wire [HFH_TS_W-1:0] push_time;
  wire [2:0] push_flags;
  wire done_valid;
  wire done_ready;
  wire done_divert;
  wire done_bad;
  wire [H_W-1:0] done_handle;
  wire [HFH_CH_W-1:0] done_channel;
  wire [HFH_SEQ_W-1:0] done_first;
  wire [HFH_SEQ_W-1:0] done_end;
  wire [HFH_CNT_W-1:0] done_index;
  wire [HFH_CNT_W-1:0] done_count;
  wire [HFH_PLEN_W-1:0] done_plen;
  wire [HFH_POFF_W-1:0] done_poff;
  wire [HFH_MOFF_W-1:0] done_moff;
  wire [3:0] done_lenfmt;
  wire [3:0] done_seqw;
  wire [HFH_TS_W-1:0] done_time;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2:0] done_flags;  // only the recovered bit is kept
  /* verilator lint_on UNUSEDSIGNAL */
  wire [7:0] pend_valid;
  wire [8*HFH_CH_W-1:0] pend_channel;

  hfh_hold_release u_release (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (clear),
      .push_valid      (push_valid),
      .push_ready      (push_ready),
      .push_handle     (push_handle),
      .push_channel    (push_channel),
      .push_good       (push_good),
      .push_bad        (push_bad),
      .push_first      (push_first),
      .push_seq        (push_seq),
      .push_skip       (push_skip),
      .push_count      (push_count),
      .push_end        (push_end),
      .push_plen       (push_plen),
      .push_poff       (push_poff),
      .push_moff       (push_moff),
      .push_lenfmt     (push_lenfmt),
      .push_seqw       (push_seqw),
      .push_time       (push_time),
      .push_flags      (push_flags),
      .st_rel_valid    (st_rel_valid),
      .st_rel_ready    (st_rel_ready),
      .st_rel_handle   (st_rel_handle),
      .st_rel_first    (st_rel_first),
      .beat_last_fire  (hold_beat_valid & hold_beat_ready & hold_beat_last),
      .hold_dec_valid  (hold_dec_valid),
      .hold_dec_action (hold_dec_action),
      .hold_dec_channel(hold_dec_channel),
      .hold_dec_seq    (hold_dec_seq),
      .hold_dec_skip   (hold_dec_skip),
      .hold_dec_count  (hold_dec_count),
      .hold_dec_plen   (hold_dec_plen),
      .hold_dec_poff   (hold_dec_poff),
      .hold_dec_moff   (hold_dec_moff),
      .hold_dec_lenfmt (hold_dec_lenfmt),
      .hold_dec_seqw   (hold_dec_seqw),
      .hold_dec_time   (hold_dec_time),
      .hold_dec_flags  (hold_dec_flags),
      .res_valid       (arb_res_valid),
      .res_bad         (arb_res_bad),
      .res_handle      (arb_res_handle),
      .hold_chk_valid  (hold_chk_valid),
      .hold_chk_bad    (hold_chk_bad),
      .hold_chk_channel(hold_chk_channel),
      .hold_chk_first  (hold_chk_first),
      .hold_chk_end    (hold_chk_end),
      .hold_chk_time   (hold_chk_time),
      .admit_valid     (msg_admit_valid[HFH_LANE_HOLD]),
      .admit_divert    (msg_admit_divert[HFH_LANE_HOLD]),
      .admit_index     (msg_admit_index[HFH_LANE_HOLD*HFH_CNT_W+:HFH_CNT_W]),
      .done_valid      (done_valid),
      .done_ready      (done_ready),
      .done_divert     (done_divert),
      .done_bad        (done_bad),
      .done_handle     (done_handle),
      .done_channel    (done_channel),
      .done_first      (done_first),
      .done_end        (done_end),
      .done_index      (done_index),
      .done_count      (done_count),
      .done_plen       (done_plen),
      .done_poff       (done_poff),
      .done_moff       (done_moff),
      .done_lenfmt     (done_lenfmt),
      .done_seqw       (done_seqw),
      .done_time       (done_time),
      .done_flags      (done_flags),
      .pend_valid      (pend_valid),
      .pend_channel    (pend_channel)
  );

  // PLACEMENTS, SHADOWS AND NEW SESSIONS
  wire [CHANNELS-1:0] wake;
  wire [CHANNELS-1:0] session_started;
  wire [CHANNELS-1:0] session_drain;
  wire [CHANNELS-1:0] chan_busy;
  wire replace_valid;
  wire place_valid;
  wire place_ready;
  wire place_fire;
  wire [H_W-1:0] place_handle;
  wire [HFH_CH_W-1:0] place_channel;
  wire [HFH_SEQ_W-1:0] place_first;
  wire [HFH_CNT_W-1:0] place_index;
  wire [HFH_SEQ_W-1:0] place_end;
  wire [HFH_CNT_W-1:0] place_count;
  wire [2:0] place_top;
  wire [HFH_PLEN_W-1:0] place_plen;
  wire [HFH_POFF_W-1:0] place_poff;
  wire [HFH_MOFF_W-1:0] place_moff;
  wire [3:0] place_lenfmt;
  wire [3:0] place_seqw;
  wire [HFH_TS_W-1:0] place_time;
  wire place_recovered;
  wire pq_push;
  wire [HFH_CH_W-1:0] pq_push_channel;
  wire pq_pop;
  wire pq_stale;
  wire [3:0] shadow_valid;
  wire [4*HFH_CH_W-1:0] shadow_channel;
  wire shadow_free_valid;
  wire shadow_free_ready;
  wire [H_W-1:0] shadow_free_handle;
  wire session_free_valid;
  wire session_free_ready;
  wire [H_W-1:0] session_free_handle;
  wire stale_free_valid;
  wire stale_free_ready;
  wire [H_W-1:0] stale_free_handle;
  wire place_report;
  wire shadow_lost_match;
  wire [HFH_CH_W-1:0] shadow_lost_channel;
  wire [CHANNELS-1:0] withhold;
  wire [CHANNELS-1:0] withhold_now;

  hfh_hold_place #(
      .CHANNELS(CHANNELS)
  ) u_place (
      .clk                  (clk),
      .rst_n                (rst_n),
      .clear                (clear),
      .slot_place_valid     (slot_place_valid),
      .slot_place_ready     (slot_place_ready),
      .slot_place_handle    (slot_place_handle),
      .slot_place_channel   (slot_place_channel),
      .slot_place_first     (slot_place_first),
      .slot_place_end       (slot_place_end),
      .slot_place_index     (slot_place_index),
      .slot_place_count     (slot_place_count),
      .slot_place_top       (slot_place_top),
      .slot_place_plen      (slot_place_plen),
      .slot_place_poff      (slot_place_poff),
      .slot_place_moff      (slot_place_moff),
      .slot_place_lenfmt    (slot_place_lenfmt),
      .slot_place_seqw      (slot_place_seqw),
      .slot_place_time      (slot_place_time),
      .slot_place_recovered (slot_place_flags[2]),
      .slot_place_shadow    (slot_place_shadow),
      .slot_place_new       (slot_place_new),
      .slot_place_after     (slot_place_after),
      .slot_place_winner    (slot_place_winner),
      .slot_place_report    (slot_place_report),
      .shadow_push_ready    (shadow_push_ready),
      .dec_new              (dec_valid & dec_new),
      .dec_channel          (dec_channel_all),
      .dec_after            (dec_after),
      .slot_open            (slot_open),
      .slot_calc            (slot_calc),
      .slot_after           (slot_after),
      .slot_channel         (slot_channel),
      .slot_first           (slot_first),
      .slot_started         (slot_started),
      .slot_withhold        (slot_withhold),
      .st_done_valid        (st_done_valid),
      .st_done_handle       (st_done_handle),
      .st_done_ok           (st_done_ok),
      .shadow_lost_match    (shadow_lost_match),
      .shadow_lost_channel  (shadow_lost_channel),
      .withhold             (withhold),
      .withhold_now         (withhold_now),
      .slots_offer_valid    (slots_offer_valid),
      .slots_offer_slot     (slots_offer_slot),
      .slots_offer_handle   (slots_offer_handle),
      .slots_offer_channel  (slots_offer_channel),
      .slots_offer_first    (slots_offer_first),
      .slots_offer_end      (slots_offer_end),
      .slots_offer_count    (slots_offer_count),
      .slots_offer_plen     (slots_offer_plen),
      .slots_offer_poff     (slots_offer_poff),
      .slots_offer_moff     (slots_offer_moff),
      .slots_offer_lenfmt   (slots_offer_lenfmt),
      .slots_offer_seqw     (slots_offer_seqw),
      .slots_offer_time     (slots_offer_time),
      .slots_offer_recovered(slots_offer_flags[2]),
      .slots_offer_res      (slots_offer_res),
      .slots_offer_bad      (slots_offer_bad),
      .slots_offer_taken    (slots_offer_taken),
      .slots_grant_valid    (slots_grant_valid),
      .slot_offer_valid     (slot_offer_valid),
      .slot_offer_slot      (slot_offer_slot),
      .slot_offer_handle    (slot_offer_handle),
      .slot_offer_channel   (slot_offer_channel),
      .slot_offer_first     (slot_offer_first),
      .slot_offer_end       (slot_offer_end),
      .slot_offer_count     (slot_offer_count),
      .slot_offer_plen      (slot_offer_plen),
      .slot_offer_poff      (slot_offer_poff),
      .slot_offer_moff      (slot_offer_moff),
      .slot_offer_lenfmt    (slot_offer_lenfmt),
      .slot_offer_seqw      (slot_offer_seqw),
      .slot_offer_time      (slot_offer_time),
      .slot_offer_recovered (slot_offer_recovered),
      .slot_offer_res       (slot_offer_res),
      .slot_offer_bad       (slot_offer_bad),
      .use_session          (use_session),
      .slot_offer_taken     (slot_offer_taken),
      .slot_grant_valid     (slot_grant_valid),
      .slot_grant_slot      (slot_grant_slot),
      .slot_grant_action    (slot_grant_action),
      .res_valid            (arb_res_valid),
      .res_bad              (arb_res_bad),
      .res_handle           (arb_res_handle),
      .chan_busy            (chan_busy),
      .arb_wake             (arb_wake),
      .slot_wake_valid      (slot_wake_valid),
      .slot_wake_channel    (slot_wake_channel),
      .wake                 (wake),
      .session_started      (session_started),
      .session_drain        (session_drain),
      .chan_clear_valid     (arb_chan_clear_valid),
      .chan_clear_channel   (arb_chan_clear_channel),
      .done_valid           (done_valid),
      .done_divert          (done_divert),
      .done_bad             (done_bad),
      .done_handle          (done_handle),
      .done_channel         (done_channel),
      .done_first           (done_first),
      .done_end             (done_end),
      .done_index           (done_index),
      .done_count           (done_count),
      .done_plen            (done_plen),
      .done_poff            (done_poff),
      .done_moff            (done_moff),
      .done_lenfmt          (done_lenfmt),
      .done_seqw            (done_seqw),
      .done_time            (done_time),
      .done_recovered       (done_flags[2]),
      .replace_valid        (replace_valid),
      .place_valid          (place_valid),
      .place_ready          (place_ready),
      .place_fire           (place_fire),
      .place_handle         (place_handle),
      .place_channel        (place_channel),
      .place_first          (place_first),
      .place_index          (place_index),
      .place_end            (place_end),
      .place_count          (place_count),
      .place_top            (place_top),
      .place_plen           (place_plen),
      .place_poff           (place_poff),
      .place_moff           (place_moff),
      .place_lenfmt         (place_lenfmt),
      .place_seqw           (place_seqw),
      .place_time           (place_time),
      .place_recovered      (place_recovered),
      .place_report         (place_report),
      .pq_push              (pq_push),
      .pq_push_channel      (pq_push_channel),
      .pq_pop               (pq_pop),
      .pq_stale             (pq_stale),
      .shadow_valid         (shadow_valid),
      .shadow_channel       (shadow_channel),
      .shadow_free_valid    (shadow_free_valid),
      .shadow_free_ready    (shadow_free_ready),
      .shadow_free_handle   (shadow_free_handle),
      .session_free_valid   (session_free_valid),
      .session_free_ready   (session_free_ready),
      .session_free_handle  (session_free_handle),
      .stale_free_valid     (stale_free_valid),
      .stale_free_ready     (stale_free_ready),
      .stale_free_handle    (stale_free_handle)
  );

  // CHANNELS
  wire [CHANNELS-1:0] head_valid;
  wire [CHANNELS*H_W-1:0] head_handle;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CHANNELS*HFH_SEQ_W-1:0] head_first;  // read by the bound checker
  /* verilator lint_on UNUSEDSIGNAL */
  wire [CHANNELS-1:0] rel_want;
  wire [CHANNELS*HFH_SEQ_W-1:0] rel_end;
  wire [CHANNELS-1:0] offer_want;
  wire [CHANNELS-1:0] lock;
  wire [CHANNELS-1:0] busy;
  wire [CHANNELS-1:0] placing;
  wire [CHANNELS-1:0] seg_any;
  wire entry_valid;
  wire [HFH_CH_W-1:0] entry_channel;
  wire pop_valid;
  wire [HFH_CH_W-1:0] pop_channel;
  wire [H_W-1:0] pop_next;
  wire [HFH_SEQ_W-1:0] pop_end;
  wire pop_keep_offer;
  wire rel_done_valid;
  wire [HFH_CH_W-1:0] rel_done_channel;
  wire offer_hold_valid;
  wire [HFH_CH_W-1:0] offer_hold_channel;
  wire link_we;
  wire [H_W-1:0] link_addr;
  wire [H_W-1:0] link_data;
  wire walk_valid;
  wire walk_ready;
  wire [K-1:0] walk_mask;
  wire [K*H_W-1:0] walk_head;
  wire [K*H_W-1:0] walk_tail;
  wire chan_free_valid;
  wire chan_free_ready;
  wire [H_W-1:0] chan_free_handle;
  wire chan_force_valid;
  wire [HFH_CH_W-1:0] chan_force_channel;
  wire chan_force_keep;
  wire chan_overflow;
  wire chan_lost;
  wire chan_released;
  wire chan_lost_valid;
  wire [H_W-1:0] chan_lost_handle;
  wire chan_lost_wait;
  wire [HFH_CH_W-1:0] chan_lost_channel;

  hfh_hold_chan #(
      .CHANNELS(CHANNELS)
  ) u_chan (
      .clk               (clk),
      .rst_n             (rst_n),
      .clear             (clear),
      .place_valid       (place_valid),
      .place_ready       (place_ready),
      .place_handle      (place_handle),
      .place_channel     (place_channel),
      .place_first       (place_first),
      .place_index       (place_index),
      .place_end         (place_end),
      .place_top         (place_top),
      .place_failed      (handle_failed[place_handle]),
      .place_report      (place_report),
      .wake_in           (wake),
      .drain             (session_drain),
      .chan_clear_valid  (arb_chan_clear_valid),
      .chan_clear_channel(arb_chan_clear_channel),
      .gap_rel_valid     (gap_rel_valid),
      .gap_rel_ready     (gap_rel_ready),
      .gap_rel_channel   (gap_rel_channel),
      .gap_rel_slot      (gap_rel_slot),
      .exp_channel       (hold_exp_channel),
      .exp_value         (arb_exp_value),
      .slot_valid        (slot_valid),
      .slot_channel      (slot_channel),
      .slot_first        (slot_first),
      .slot_top          (slot_top),
      .slot_offer_set    (slot_offer_set),
      .link_we           (link_we),
      .link_addr         (link_addr),
      .link_data         (link_data),
      .head_valid        (head_valid),
      .head_handle       (head_handle),
      .head_first        (head_first),
      .rel_want          (rel_want),
      .rel_end           (rel_end),
      .lock              (lock),
      .pop_valid         (pop_valid),
      .pop_channel       (pop_channel),
      .pop_next          (pop_next),
      .pop_end           (pop_end),
      .pop_keep_offer    (pop_keep_offer),
      .rel_done_valid    (rel_done_valid),
      .rel_done_channel  (rel_done_channel),
      .offer_want        (offer_want),
      .offer_hold_valid  (offer_hold_valid),
      .offer_hold_channel(offer_hold_channel),
      .walk_valid        (walk_valid),
      .walk_ready        (walk_ready),
      .walk_mask         (walk_mask),
      .walk_head         (walk_head),
      .walk_tail         (walk_tail),
      .busy              (busy),
      .placing           (placing),
      .seg_any           (seg_any),
      .entry_valid       (entry_valid),
      .entry_channel     (entry_channel),
      .free_valid        (chan_free_valid),
      .free_ready        (chan_free_ready),
      .free_handle       (chan_free_handle),
      .rng_valid         (rng_valid),
      .rng_kind          (rng_kind),
      .rng_channel       (rng_channel),
      .rng_slot          (rng_slot),
      .rng_first         (rng_first),
      .rng_end           (rng_end),
      .rng_force_valid   (chan_force_valid),
      .rng_force_channel (chan_force_channel),
      .rng_force_keep    (chan_force_keep),
      .overflow_event    (chan_overflow),
      .lost_event        (chan_lost),
      .released_event    (chan_released),
      .shadow_lost_valid (chan_lost_valid),
      .shadow_lost_handle(chan_lost_handle),
      .shadow_lost_channel(chan_lost_channel),
      .shadow_lost_wait  (chan_lost_wait)
  );

  // OFFERS
  wire offer_free_valid;
  wire offer_free_ready;
  wire [H_W-1:0] offer_free_handle;
  wire offer_force_valid;
  wire [HFH_CH_W-1:0] offer_force_channel;
  wire offer_lost_valid;
  wire [H_W-1:0] offer_lost_handle;
  wire offer_lost_wait;
  wire [HFH_CH_W-1:0] offer_lost_channel;

  hfh_hold_offer #(
      .CHANNELS(CHANNELS)
  ) u_offer (
      .clk                 (clk),
      .rst_n               (rst_n),
      .clear               (clear),
      .desc_we             (place_fire),
      .desc_handle         (place_handle),
      .desc_first          (place_first),
      .desc_index          (place_index),
      .desc_end            (place_end),
      .desc_count          (place_count),
      .desc_plen           (place_plen),
      .desc_poff           (place_poff),
      .desc_moff           (place_moff),
      .desc_lenfmt         (place_lenfmt),
      .desc_seqw           (place_seqw),
      .desc_time           (place_time),
      .desc_recovered      (place_recovered),
      .desc_report         (place_report),
      .link_we             (link_we),
      .link_addr           (link_addr),
      .link_data           (link_data),
      .head_valid          (head_valid),
      .head_handle         (head_handle),
      .offer_want          (offer_want),
      .rel_want            (rel_want),
      .rel_end             (rel_end),
      .busy                (busy),
      .entry_valid         (entry_valid),
      .entry_channel       (entry_channel),
      .lock                (lock),
      .withhold            (withhold),
      .withhold_now        (withhold_now),
      .slot_offer_valid    (slot_offer_valid),
      .slot_offer_slot     (slot_offer_slot),
      .slot_offer_handle   (slot_offer_handle),
      .slot_offer_channel  (slot_offer_channel),
      .slot_offer_first    (slot_offer_first),
      .slot_offer_end      (slot_offer_end),
      .slot_offer_count    (slot_offer_count),
      .slot_offer_plen     (slot_offer_plen),
      .slot_offer_poff     (slot_offer_poff),
      .slot_offer_moff     (slot_offer_moff),
      .slot_offer_lenfmt   (slot_offer_lenfmt),
      .slot_offer_seqw     (slot_offer_seqw),
      .slot_offer_time     (slot_offer_time),
      .slot_offer_recovered(slot_offer_recovered),
      .slot_offer_res      (slot_offer_res),
      .slot_offer_bad      (slot_offer_bad),
      .slot_offer_start    (use_session),
      .slot_offer_taken    (slot_offer_taken),
      .slot_grant_valid    (slot_grant_valid),
      .slot_grant_slot     (slot_grant_slot),
      .slot_grant_action   (slot_grant_action),
      .slot_grant_winner   (slot_grant_winner),
      .slot_grant_lost     (slot_grant_lost),
      .handle_failed       (handle_failed),
      .hold_cand_valid     (hold_cand_valid),
      .hold_cand_ready     (hold_cand_ready),
      .hold_cand_release   (hold_cand_release),
      .hold_cand_channel   (hold_cand_channel),
      .hold_cand_handle    (hold_cand_handle),
      .hold_cand_seq       (hold_cand_seq),
      .hold_cand_count     (hold_cand_count),
      .hold_cand_index     (hold_cand_index),
      .hold_cand_good      (hold_cand_good),
      .hold_cand_start     (hold_cand_start),
      .hold_cand_recovered (hold_cand_recovered),
      .arb_grant_valid     (arb_grant_valid),
      .arb_grant_action    (arb_grant_action),
      .arb_grant_handle    (arb_grant_handle),
      .arb_grant_seq       (arb_grant_seq),
      .arb_grant_skip      (arb_grant_skip),
      .arb_grant_flags     (arb_grant_flags),
      .arb_grant_winner    (arb_grant_winner),
      .pop_valid           (pop_valid),
      .pop_channel         (pop_channel),
      .pop_next            (pop_next),
      .pop_end             (pop_end),
      .pop_keep_offer      (pop_keep_offer),
      .rel_done_valid      (rel_done_valid),
      .rel_done_channel    (rel_done_channel),
      .offer_hold_valid    (offer_hold_valid),
      .offer_hold_channel  (offer_hold_channel),
      .push_valid          (push_valid),
      .push_ready          (push_ready),
      .push_handle         (push_handle),
      .push_channel        (push_channel),
      .push_good           (push_good),
      .push_bad            (push_bad),
      .push_first          (push_first),
      .push_seq            (push_seq),
      .push_skip           (push_skip),
      .push_count          (push_count),
      .push_end            (push_end),
      .push_plen           (push_plen),
      .push_poff           (push_poff),
      .push_moff           (push_moff),
      .push_lenfmt         (push_lenfmt),
      .push_seqw           (push_seqw),
      .push_time           (push_time),
      .push_flags          (push_flags),
      .walk_valid          (walk_valid),
      .walk_ready          (walk_ready),
      .walk_mask           (walk_mask),
      .walk_head           (walk_head),
      .walk_tail           (walk_tail),
      .free_valid          (offer_free_valid),
      .free_ready          (offer_free_ready),
      .free_handle         (offer_free_handle),
      .force_valid         (offer_force_valid),
      .force_channel       (offer_force_channel),
      .shadow_lost_valid   (offer_lost_valid),
      .shadow_lost_handle  (offer_lost_handle),
      .shadow_lost_channel (offer_lost_channel),
      .shadow_lost_wait    (offer_lost_wait)
  );

  // CHANNELS WITH KEPT PACKETS
  hfh_hold_busy #(
      .CHANNELS(CHANNELS)
  ) u_busy (
      .clk               (clk),
      .rst_n             (rst_n),
      .clear             (clear),
      .dec_valid         (dec_valid & ~dec_new),
      .dec_action        (dec_action),
      .dec_channel       ({fix_dec_channel, arb_dec_channel}),
      .slot_kept         (slot_kept),
      .slot_channel      (slot_channel),
      .queue_kept        (queue_kept),
      .queue_kept_channel(queue_kept_channel),
      .queue_push        (pq_push),
      .queue_push_channel(pq_push_channel),
      .queue_pop         (pq_pop),
      .replace_valid     (replace_valid),
      .replace_channel   (done_channel),
      .placing           (placing),
      .seg_any           (seg_any),
      .lock              (lock),
      .shadow_valid      (shadow_valid),
      .shadow_channel    (shadow_channel),
      .pend_valid        (pend_valid),
      .pend_channel      (pend_channel),
      .chan_clear_valid  (arb_chan_clear_valid),
      .chan_clear_channel(arb_chan_clear_channel),
      .queue_stale       (pq_stale),
      .hold_chan_busy    (chan_busy)
  );

  generate
    if (CHANNELS < HFH_CHANNELS) begin : g_busy_pad
      assign hold_chan_busy = {{(HFH_CHANNELS - CHANNELS) {1'b0}}, chan_busy | session_started};
    end else begin : g_busy_full
      assign hold_chan_busy = chan_busy | session_started;
    end
  endgenerate

  // FREES, FORCED RELEASES AND EVENTS
  hfh_hold_free u_free (
      .clk                (clk),
      .rst_n              (rst_n),
      .clear              (clear),
      .slot_free_valid    (slot_free_valid),
      .slot_free_ready    (slot_free_ready),
      .slot_free_handle   (slot_free_handle),
      .shadow_free_valid  (shadow_free_valid),
      .shadow_free_ready  (shadow_free_ready),
      .shadow_free_handle (shadow_free_handle),
      .done_valid         (done_valid),
      .done_ready         (done_ready),
      .done_divert        (done_divert),
      .done_bad           (done_bad),
      .done_handle        (done_handle),
      .place_ready        (place_ready),
      .offer_free_valid   (offer_free_valid),
      .offer_free_ready   (offer_free_ready),
      .offer_free_handle  (offer_free_handle),
      .chan_free_valid    (chan_free_valid),
      .chan_free_ready    (chan_free_ready),
      .chan_free_handle   (chan_free_handle),
      .session_free_valid (session_free_valid),
      .session_free_ready (session_free_ready),
      .session_free_handle(session_free_handle),
      .stale_free_valid   (stale_free_valid),
      .stale_free_ready   (stale_free_ready),
      .stale_free_handle  (stale_free_handle),
      .free_valid         (free_valid),
      .free_ready         (free_ready),
      .free_handle        (free_handle),
      .offer_force_valid  (offer_force_valid),
      .offer_force_channel(offer_force_channel),
      .chan_force_valid   (chan_force_valid),
      .chan_force_channel (chan_force_channel),
      .chan_force_keep    (chan_force_keep),
      .chan_overflow      (chan_overflow),
      .chan_lost          (chan_lost),
      .chan_released      (chan_released),
      .rng_force_valid    (rng_force_valid),
      .rng_force_channel  (rng_force_channel),
      .rng_force_keep     (rng_force_keep),
      .hold_event         (hold_event),
      .hold_drop_event    (hold_drop_event),
      .early_lost_valid   (slot_lost_match || shadow_lost_match),
      .early_lost_handle  (st_done_handle),
      .early_lost_channel (slot_lost_match ? slot_lost_channel : shadow_lost_channel),
      .offer_lost_valid   (offer_lost_valid),
      .offer_lost_handle  (offer_lost_handle),
      .offer_lost_channel (offer_lost_channel),
      .offer_lost_wait    (offer_lost_wait),
      .chan_lost_valid    (chan_lost_valid),
      .chan_lost_handle   (chan_lost_handle),
      .chan_lost_channel  (chan_lost_channel),
      .chan_lost_wait     (chan_lost_wait),
      .hold_shadow_lost_valid (hold_shadow_lost_valid),
      .hold_shadow_lost_handle(hold_shadow_lost_handle),
      .hold_shadow_lost_channel(hold_shadow_lost_channel)
  );

endmodule
