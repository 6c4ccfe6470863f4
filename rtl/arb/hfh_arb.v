// Sequence arbitration: decides every line header against its channel's expected sequence.

module hfh_arb (
    clk,
    rst_n,
    clear,
    quiesce,
    rx_hdr_valid,
    rx_hdr_kind,
    rx_hdr_channel,
    rx_hdr_session,
    rx_hdr_seq,
    rx_hdr_count,
    rx_hdr_plen,
    rx_hdr_poff,
    rx_hdr_time,
    rx_hdr_tag,
    rx_hdr_fec,
    rx_fc_valid,
    rx_fc_bad,
    rx_fc_tag,
    chan_prof,
    prof,
    arb_dec_valid,
    arb_dec_action,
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
    arb_dec_epoch,
    arb_chk_valid,
    arb_chk_bad,
    arb_chk_channel,
    arb_chk_first,
    arb_chk_end,
    arb_chk_time,
    msg_done_valid,
    msg_done_channel,
    chan_rst_valid,
    chan_rst_channel,
    chan_rst_busy,
    arb_chan_clear_valid,
    arb_chan_clear_channel,
    stat_channel,
    stat_expect,
    stat_state,
    arb_event,
    req_chan_open,
    rec_unsolicited,
    sess_rd_channel,
    sess_rd_session,
    arb_fx_event,
    fix_hdr_valid,
    fix_hdr_ready,
    fix_hdr_kind,
    fix_hdr_channel,
    fix_hdr_session,
    fix_hdr_seq,
    fix_hdr_count,
    fix_hdr_plen,
    fix_hdr_time,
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
    fix_chk_valid,
    fix_chk_bad,
    fix_chk_channel,
    fix_chk_first,
    fix_chk_end,
    fix_chk_time,
    arb_dec_handle,
    arb_dec_first,
    arb_dec_winner,
    fix_dec_winner,
    hold_hdl_valid,
    hold_hdl_handle,
    arb_res_valid,
    arb_res_bad,
    arb_res_handle,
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
    msg_admit_valid,
    msg_admit_divert,
    msg_admit_index,
    msg_admit_channel,
    msg_admit_follow,
    hold_chan_busy,
    hold_shadow_lost_valid,
    hold_shadow_lost_handle,
    hold_shadow_lost_channel
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hfh_defs.vh"
  `include "hfh_arb_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Channels kept in state; smaller only for formal runs
  parameter integer CHANNELS = HFH_CHANNELS;

  localparam L = HFH_LINES;
  localparam PAIRS = HFH_LINES - 1;
  localparam SRC_W = 3;
  localparam H_W = HFH_HANDLE_W;
  localparam SLOT_W = 2;
  localparam PKT_W = 8;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire quiesce;

  // RECEIVER HEADERS AND FRAME CHECKS
  input wire [L-1:0] rx_hdr_valid;
  input wire [L*HFH_KIND_W-1:0] rx_hdr_kind;
  input wire [L*HFH_CH_W-1:0] rx_hdr_channel;
  input wire [L*HFH_SESS_W-1:0] rx_hdr_session;
  input wire [L*HFH_SEQ_W-1:0] rx_hdr_seq;
  input wire [L*HFH_CNT_W-1:0] rx_hdr_count;
  input wire [L*HFH_PLEN_W-1:0] rx_hdr_plen;
  input wire [L*HFH_POFF_W-1:0] rx_hdr_poff;
  input wire [L*HFH_TS_W-1:0] rx_hdr_time;
  input wire [L*HFH_TAG_W-1:0] rx_hdr_tag;
  // The FEC fields are for the FEC units, which take them from the same record.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [L*32-1:0] rx_hdr_fec;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [L-1:0] rx_fc_valid;
  input wire [L-1:0] rx_fc_bad;
  input wire [L*HFH_TAG_W-1:0] rx_fc_tag;

  // CONFIGURATION
  input wire [HFH_CHANNELS*HFH_PROF_IDX_W-1:0] chan_prof;
  // Offsets of the venue fields and the end-of-session value are used by the receivers only.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [HFH_PROFILES*HFH_PROF_W-1:0] prof;
  /* verilator lint_on UNUSEDSIGNAL */

  // DECISIONS
  output wire [L-1:0] arb_dec_valid;
  output wire [L*HFH_ACT_W-1:0] arb_dec_action;
  output wire [L*HFH_CH_W-1:0] arb_dec_channel;
  output wire [L*HFH_SEQ_W-1:0] arb_dec_seq;
  output wire [L*HFH_SKIP_W-1:0] arb_dec_skip;
  output wire [L*HFH_CNT_W-1:0] arb_dec_count;
  output wire [L*HFH_PLEN_W-1:0] arb_dec_plen;
  output wire [L*HFH_POFF_W-1:0] arb_dec_poff;
  output wire [L*HFH_MOFF_W-1:0] arb_dec_moff;
  output wire [L*4-1:0] arb_dec_lenfmt;
  output wire [L*4-1:0] arb_dec_seqw;
  output wire [L*HFH_TS_W-1:0] arb_dec_time;
  output wire [L*3-1:0] arb_dec_flags;
  output wire [L-1:0] arb_dec_epoch;

  // CHECK RESULTS
  output wire [L-1:0] arb_chk_valid;
  output wire [L-1:0] arb_chk_bad;
  output wire [L*HFH_CH_W-1:0] arb_chk_channel;
  output wire [L*HFH_SEQ_W-1:0] arb_chk_first;
  output wire [L*HFH_SEQ_W-1:0] arb_chk_end;
  output wire [L*HFH_TS_W-1:0] arb_chk_time;

  // MESSAGE UNIT, CHANNEL RESET, STATUS, COUNTERS
  input wire [HFH_LANES-1:0] msg_done_valid;
  input wire [HFH_LANES*HFH_CH_W-1:0] msg_done_channel;
  input wire chan_rst_valid;
  input wire [HFH_CH_W-1:0] chan_rst_channel;
  output wire chan_rst_busy;
  output wire arb_chan_clear_valid;
  output wire [HFH_CH_W-1:0] arb_chan_clear_channel;
  input wire [HFH_CH_W-1:0] stat_channel;
  output wire [HFH_SEQ_W-1:0] stat_expect;
  output wire [7:0] stat_state;
  output wire [HFH_AM_EV_N*HFH_EV_CNT_W-1:0] arb_event;

  // REQUEST UNIT
  input wire [HFH_CHANNELS-1:0] req_chan_open;
  input wire rec_unsolicited;
  input wire [HFH_CH_W-1:0] sess_rd_channel;
  output wire [HFH_SESS_W-1:0] sess_rd_session;
  output wire [HFH_FX_EV_N*HFH_EV_CNT_W-1:0] arb_fx_event;

  // REBUILT PACKETS
  input wire fix_hdr_valid;
  output wire fix_hdr_ready;
  input wire [HFH_KIND_W-1:0] fix_hdr_kind;
  input wire [HFH_CH_W-1:0] fix_hdr_channel;
  input wire [HFH_SESS_W-1:0] fix_hdr_session;
  input wire [HFH_SEQ_W-1:0] fix_hdr_seq;
  input wire [HFH_CNT_W-1:0] fix_hdr_count;
  input wire [HFH_PLEN_W-1:0] fix_hdr_plen;
  input wire [HFH_TS_W-1:0] fix_hdr_time;
  output wire fix_dec_valid;
  output wire [HFH_ACT_W-1:0] fix_dec_action;
  output wire [HFH_HANDLE_W-1:0] fix_dec_handle;
  output wire [HFH_CH_W-1:0] fix_dec_channel;
  output wire [HFH_SEQ_W-1:0] fix_dec_seq;
  output wire [HFH_SKIP_W-1:0] fix_dec_skip;
  output wire [HFH_CNT_W-1:0] fix_dec_count;
  output wire [HFH_PLEN_W-1:0] fix_dec_plen;
  output wire [HFH_POFF_W-1:0] fix_dec_poff;
  output wire [HFH_MOFF_W-1:0] fix_dec_moff;
  output wire [3:0] fix_dec_lenfmt;
  output wire [3:0] fix_dec_seqw;
  output wire [HFH_TS_W-1:0] fix_dec_time;
  output wire [2:0] fix_dec_flags;
  output wire fix_chk_valid;
  output wire fix_chk_bad;
  output wire [HFH_CH_W-1:0] fix_chk_channel;
  output wire [HFH_SEQ_W-1:0] fix_chk_first;
  output wire [HFH_SEQ_W-1:0] fix_chk_end;
  output wire [HFH_TS_W-1:0] fix_chk_time;

  // HOLD UNIT
  output wire [L*H_W-1:0] arb_dec_handle;
  output wire [L-1:0] arb_dec_first;  // a HOLD decision of a first packet after a reset
  output wire [L*H_W-1:0] arb_dec_winner;
  output wire [H_W-1:0] fix_dec_winner;
  input wire [HFH_SOURCES-1:0] hold_hdl_valid;
  input wire [HFH_SOURCES*H_W-1:0] hold_hdl_handle;
  output wire [HFH_SOURCES-1:0] arb_res_valid;
  output wire [HFH_SOURCES-1:0] arb_res_bad;
  output wire [HFH_SOURCES*H_W-1:0] arb_res_handle;
  input wire hold_cand_valid;
  output wire hold_cand_ready;
  input wire hold_cand_release;
  input wire [HFH_CH_W-1:0] hold_cand_channel;
  input wire [H_W-1:0] hold_cand_handle;
  input wire [HFH_SEQ_W-1:0] hold_cand_seq;
  input wire [HFH_CNT_W-1:0] hold_cand_count;
  input wire [HFH_CNT_W-1:0] hold_cand_index;
  input wire hold_cand_good;
  input wire hold_cand_start;
  input wire hold_cand_recovered;
  output wire arb_grant_valid;
  output wire [HFH_ACT_W-1:0] arb_grant_action;
  output wire [H_W-1:0] arb_grant_handle;
  output wire [HFH_SEQ_W-1:0] arb_grant_seq;
  output wire [HFH_SKIP_W-1:0] arb_grant_skip;
  output wire [2:0] arb_grant_flags;
  output wire [H_W-1:0] arb_grant_winner;
  input wire [HFH_CH_W-1:0] hold_exp_channel;
  output wire [HFH_SEQ_W-1:0] arb_exp_value;
  output wire [HFH_CHANNELS-1:0] arb_wake;
  input wire [HFH_LANES-1:0] msg_admit_valid;
  input wire [HFH_LANES-1:0] msg_admit_divert;
  input wire [HFH_LANES*HFH_CNT_W-1:0] msg_admit_index;
  // The channel of a report is checked against the queue by the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [HFH_LANES*HFH_CH_W-1:0] msg_admit_channel;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [HFH_LANES-1:0] msg_admit_follow;
  // Not read, because a heartbeat beyond E is held whatever hold keeps of its channel.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [HFH_CHANNELS-1:0] hold_chan_busy;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire hold_shadow_lost_valid;
  input wire [H_W-1:0] hold_shadow_lost_handle;
  input wire [HFH_CH_W-1:0] hold_shadow_lost_channel;

  // SLOT 0 AND STAGE 0 INPUTS
  wire [L-1:0] in_valid;
  wire [L*HFH_KIND_W-1:0] in_kind;
  wire [L*HFH_CH_W-1:0] in_channel;
  wire [L*HFH_SESS_W-1:0] in_session;
  wire [L*HFH_SEQ_W-1:0] in_seq;
  wire [L*HFH_CNT_W-1:0] in_count;
  wire [L-1:0] in_fc_valid;

  // STAGE 0: FIELDS AND PROFILE
  wire [L*3-1:0] h0_top;
  wire [L*HFH_MOFF_W-1:0] h0_moff;
  wire [L*4-1:0] h0_lenfmt;
  wire [L*HFH_SEQ_W-1:0] h0_seq;
  wire [L*HFH_CNT_W-1:0] h0_count;
  wire [L*HFH_SEQ_W-1:0] h0_end;
  wire [L-1:0] h0_own;
  wire [L*PAIRS-1:0] h0_same_session;
  wire [L-1:0] h0_unmatched;

  hfh_arb_fields u_fields (
      .rx_hdr_valid   (in_valid),
      .rx_hdr_kind    (in_kind),
      .rx_hdr_channel (in_channel),
      .rx_hdr_session (in_session),
      .rx_hdr_seq     (in_seq),
      .rx_hdr_count   (in_count),
      .rx_hdr_tag     (rx_hdr_tag),
      .rx_fc_valid    (in_fc_valid),
      .rx_fc_tag      (rx_fc_tag),
      .chan_prof      (chan_prof),
      .prof           (prof),
      .req_chan_open  (req_chan_open),
      .rec_unsolicited(rec_unsolicited),
      .h0_top         (h0_top),
      .h0_moff        (h0_moff),
      .h0_lenfmt      (h0_lenfmt),
      .h0_seq         (h0_seq),
      .h0_count       (h0_count),
      .h0_end         (h0_end),
      .h0_own         (h0_own),
      .h0_same_session(h0_same_session),
      .h0_unmatched   (h0_unmatched)
  );


  // STAGE 1 REGISTERS
  wire [L-1:0] h1_valid;
  wire [L-1:0] h1_live;
  wire h1_fix;  // slot 0 holds a rebuilt packet
  wire h1_cand;  // slot 0 holds a hold candidate
  wire h1_cand_release;
  wire h1_cand_good;
  wire h1_cand_empty;  // offered packet without messages, a held heartbeat
  wire h1_cand_start;
  wire h1_cand_recovered;
  wire [H_W-1:0] h1_cand_handle;
  wire [HFH_CNT_W-1:0] h1_cand_index;
  wire [L*HFH_KIND_W-1:0] h1_kind;
  wire [L*HFH_CH_W-1:0] h1_channel;
  wire [L*HFH_SESS_W-1:0] h1_session;
  wire [L*HFH_SEQ_W-1:0] h1_seq;
  wire [L*HFH_CNT_W-1:0] h1_count;
  wire [L*HFH_SEQ_W-1:0] h1_end;
  wire [L*HFH_PLEN_W-1:0] h1_plen;
  wire [L*HFH_POFF_W-1:0] h1_poff;
  wire [L*HFH_TS_W-1:0] h1_time;
  wire [L*HFH_TAG_W-1:0] h1_tag;
  wire [L-1:0] h1_own;
  wire [L-1:0] h1_own_bad;
  wire [L*3-1:0] h1_top;
  wire [L*HFH_MOFF_W-1:0] h1_moff;
  wire [L*4-1:0] h1_lenfmt;
  wire [L*PAIRS-1:0] h1_same_session;
  wire [L-1:0] h1_unmatched;
  wire [L*PAIRS-1:0] h1_pair_ge_seq;
  wire [L*PAIRS-1:0] h1_pair_ge_end;
  wire [L*PAIRS*HFH_SKIP_W-1:0] h1_pair_offset;
  wire [L-1:0] f1_valid;  // frame checks other than a header's own
  wire [L-1:0] f1_bad;
  wire [L*HFH_TAG_W-1:0] f1_tag;
  wire [L*PAIRS-1:0] h1_same_channel;

  // STATE READS AND RECORDS
  wire [L*HFH_SEQ_W-1:0] read0_expect;
  wire [L*HFH_SEQ_W-1:0] read0_restore;
  wire [L-1:0] st_valid;
  wire [L-1:0] st_gap;
  wire [L-1:0] st_start;
  wire [L*SLOT_W-1:0] st_cur;
  wire [L*SLOT_W-1:0] st_prev;
  wire [L-1:0] st_prev_ok;
  wire [L*HFH_PH_W-1:0] st_phase;
  wire [L*SLOT_W-1:0] st_wait;
  wire [L-1:0] st_busy;
  wire [L*HFH_LANE_W-1:0] st_lane;
  wire [L-1:0] st_resetting;
  wire [L-1:0] st_full;
  wire [L*3-1:0] st_slot_eq;
  wire [L-1:0] rec_valid;
  wire [L*HFH_CH_W-1:0] rec_channel;
  wire [L*HFH_TAG_W-1:0] rec_tag;
  wire [L-1:0] rec_deliver;
  wire [L-1:0] rec_hold;
  wire [L-1:0] rec_first;
  wire [L*HFH_SEQ_W-1:0] rec_cancel_first;
  wire [L*HFH_SEQ_W-1:0] rec_end;
  wire [L*HFH_TS_W-1:0] rec_time;
  wire [L-1:0] rec_gap;
  wire [L-1:0] rec_start;
  wire [CHANNELS-1:0] chan_wake;

  // Read only by the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [L*HFH_SEQ_W-1:0] rec_restore;
  wire [L*H_W-1:0] rec_handle;
  wire [CHANNELS*PKT_W-1:0] chan_count;
  wire [L-1:0] dec_in_order;
  wire [HFH_LANES-1:0] admit_empty;
  wire [HFH_LANES-1:0] admit_full;
  wire [HFH_LANES*HFH_CH_W-1:0] admit_report_channel;
  wire [HFH_LANES-1:0] admit_order_error;
  /* verilator lint_on UNUSEDSIGNAL */

  // STAGE 1 DECISIONS
  wire [L-1:0] dec_direct;
  wire [L-1:0] dec_first;
  wire [L-1:0] dec_held_new;
  wire [L-1:0] dec_held_empty;
  wire [L-1:0] dec_shadow;
  wire [L*H_W-1:0] dec_winner;
  wire [L*HFH_LINE_W-1:0] dec_winner_line;
  wire [L-1:0] dec_wait_start;
  wire [L-1:0] dec_switched;
  wire [L-1:0] dec_sess_set;
  wire [L*SLOT_W-1:0] dec_sess_cur;
  wire [L*SLOT_W-1:0] dec_sess_prev;
  wire [L-1:0] dec_sess_prev_ok;
  wire [L*HFH_PH_W-1:0] dec_sess_phase;
  wire [L*SLOT_W-1:0] dec_sess_wait;
  wire [L-1:0] dec_advance;
  wire [L-1:0] dec_commit;
  wire [L-1:0] dec_set_record;
  wire dec_cand_record;
  wire dec_cand_grant;
  wire [L-1:0] dec_held;
  wire [L-1:0] dec_duplicate;
  wire [L-1:0] dec_old_session;
  wire [L-1:0] dec_hold_drop;
  wire [L-1:0] dec_reset_drop;
  wire [L-1:0] dec_unmatched;
  wire [L-1:0] dec_heartbeat;
  wire [L-1:0] dec_eos;
  wire [L*SRC_W-1:0] dec_source;
  wire [L*HFH_SEQ_W-1:0] dec_out_seq;
  wire [L*HFH_SKIP_W-1:0] dec_out_skip;
  wire [L*3-1:0] dec_out_flags;
  wire [L-1:0] dec_save_gap;
  wire [L-1:0] dec_save_start;
  wire [L*HFH_SEQ_W-1:0] dec_cancel_first;
  wire [L-1:0] fc_hit;

  // HOLD UNIT SIGNALS
  wire [L-1:0] dec_keep;
  wire [L-1:0] cand_slot;
  wire [L-1:0] cand_record_line;
  wire [L*H_W-1:0] record_handle;
  wire [L-1:0] keep_ok;
  wire cand_open;
  wire [HFH_LINE_W-1:0] cand_line;
  wire [HFH_TAG_W-1:0] cand_tag;
  wire [L-1:0] new_commit;
  wire [L-1:0] new_drop;
  wire [L-1:0] new_open;
  wire [L*HFH_CH_W-1:0] kept_channel;
  wire [L-1:0] kept_open;
  wire [HFH_EV_CNT_W-1:0] shadow_dup;
  wire divert_apply;
  wire [HFH_CH_W-1:0] divert_channel;
  wire [HFH_SEQ_W-1:0] divert_value;
  wire divert_gap;
  wire divert_first;
  wire [L-1:0] push_gap;
  wire [L-1:0] push_first;
  wire [L-1:0] divert_record;
  wire divert_toggle;
  wire [L-1:0] record_keep;
  wire [L-1:0] restore_bad;
  wire [L-1:0] h1_epoch;
  wire [L-1:0] divert_busy;  // a diversion of the header's channel waits for its write
  wire [CHANNELS-1:0] divert_wake;
  wire [HFH_LANES-1:0] push_valid;
  wire [HFH_LANES*HFH_SEQ_W-1:0] push_seq;
  wire [HFH_LANES*3-1:0] push_top;
  wire [HFH_LANES-1:0] push_record;
  wire [HFH_LANES*HFH_LINE_W-1:0] push_line;
  wire [HFH_LANES*HFH_TAG_W-1:0] push_tag;
  wire [HFH_LANES-1:0] push_cancel;
  wire [HFH_LANES-1:0] push_epoch;
  wire [HFH_LANES*HFH_CH_W-1:0] push_channel;
  wire [L-1:0] fc_bad_hit;
  wire cand_defer;
  wire lost_drop;
  wire [HFH_CH_W-1:0] lost_drop_channel;
  wire [L-1:0] lost_end;  // per stage 1 header: lost_drop of its channel
  wire lost_wake;
  wire [HFH_CH_W-1:0] lost_wake_channel;
  wire [CHANNELS-1:0] chan_promote;
  wire [HFH_CHANNELS-1:0] chan_promote_all;
  wire lost_promote;  // promotion bit of the registered lost report's channel

  // A bad check of a record marked by a diversion restores nothing, so the stage 0 and 1
  // logic and the channel state see it as good. The lanes and hold get the real result.
  assign restore_bad = f1_bad & ~record_keep;

  // STAGE 0: COMPARES AND FORWARDING
  wire [L-1:0] fwd_ge_seq;
  wire [L-1:0] fwd_ge_end;
  wire [L*HFH_SKIP_W-1:0] fwd_offset;
  wire [L*HFH_SEQ_W-1:0] fwd_expect;
  wire [L-1:0] restore_ge_seq;
  wire [L-1:0] restore_ge_end;
  wire [L*HFH_SKIP_W-1:0] restore_offset;
  wire [L*HFH_SEQ_W-1:0] restore_expect;
  wire [L-1:0] rec_shadowed;
  wire [L-1:0] promote_open;
  wire [L-1:0] promote_drop;
  wire [L-1:0] promote_fail;
  wire cand_stale;
  wire [L*PAIRS-1:0] pair_ge_seq;
  wire [L*PAIRS-1:0] pair_ge_end;
  wire [L*PAIRS*HFH_SKIP_W-1:0] pair_offset;
  wire [L*PAIRS-1:0] pair_d_ge_end;

  hfh_arb_forward u_forward (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (clear),
      .same_channel  (h1_same_channel),
      .read0_expect  (read0_expect),
      .read0_restore (read0_restore),
      .hdr_channel   (in_channel),
      .h0_seq        (h0_seq),
      .h0_count      (h0_count),
      .h0_top        (h0_top),
      .h1_channel    (h1_channel),
      .h1_seq        (h1_seq),
      .h1_end        (h1_end),
      .fc_hit        (fc_hit),
      .f1_bad        (restore_bad),
      .rec_first     (rec_first),
      .rec_channel   (rec_channel),
      .dec_commit    (dec_commit),
      .dec_set_record(dec_set_record),
      .dec_first     (dec_first),
      .dec_source    (dec_source),
      .fwd_ge_seq    (fwd_ge_seq),
      .fwd_ge_end    (fwd_ge_end),
      .fwd_offset    (fwd_offset),
      .fwd_expect    (fwd_expect),
      .restore_ge_seq(restore_ge_seq),
      .restore_ge_end(restore_ge_end),
      .restore_offset(restore_offset),
      .restore_expect(restore_expect),
      .pair_ge_seq   (pair_ge_seq),
      .pair_ge_end   (pair_ge_end),
      .pair_offset   (pair_offset),
      .pair_d_ge_end (pair_d_ge_end)
  );

  // STAGE 1 REGISTERS, SLOT 0 SHARING AND RECORD HANDLES
  hfh_arb_stage1 u_stage1 (
      .clk                (clk),
      .rst_n              (rst_n),
      .clear              (clear),
      .quiesce            (quiesce),
      .rx_hdr_valid       (rx_hdr_valid),
      .rx_hdr_kind        (rx_hdr_kind),
      .rx_hdr_channel     (rx_hdr_channel),
      .rx_hdr_session     (rx_hdr_session),
      .rx_hdr_seq         (rx_hdr_seq),
      .rx_hdr_count       (rx_hdr_count),
      .rx_hdr_plen        (rx_hdr_plen),
      .rx_hdr_poff        (rx_hdr_poff),
      .rx_hdr_time        (rx_hdr_time),
      .rx_hdr_tag         (rx_hdr_tag),
      .rx_fc_valid        (rx_fc_valid),
      .rx_fc_bad          (rx_fc_bad),
      .rx_fc_tag          (rx_fc_tag),
      .fix_hdr_valid      (fix_hdr_valid),
      .fix_hdr_ready      (fix_hdr_ready),
      .fix_hdr_kind       (fix_hdr_kind),
      .fix_hdr_channel    (fix_hdr_channel),
      .fix_hdr_session    (fix_hdr_session),
      .fix_hdr_seq        (fix_hdr_seq),
      .fix_hdr_count      (fix_hdr_count),
      .fix_hdr_plen       (fix_hdr_plen),
      .fix_hdr_time       (fix_hdr_time),
      .hold_cand_valid    (hold_cand_valid),
      .hold_cand_ready    (hold_cand_ready),
      .hold_cand_release  (hold_cand_release),
      .hold_cand_channel  (hold_cand_channel),
      .hold_cand_handle   (hold_cand_handle),
      .hold_cand_seq      (hold_cand_seq),
      .hold_cand_count    (hold_cand_count),
      .hold_cand_index    (hold_cand_index),
      .hold_cand_good     (hold_cand_good),
      .hold_cand_start    (hold_cand_start),
      .hold_cand_recovered(hold_cand_recovered),
      .hold_hdl_valid     (hold_hdl_valid),
      .hold_hdl_handle    (hold_hdl_handle[L*H_W-1:0]),
      .fix_dec_valid      (fix_dec_valid),
      .fix_dec_action     (fix_dec_action),
      .in_valid           (in_valid),
      .in_kind            (in_kind),
      .in_channel         (in_channel),
      .in_session         (in_session),
      .in_seq             (in_seq),
      .in_count           (in_count),
      .in_fc_valid        (in_fc_valid),
      .h0_top             (h0_top),
      .h0_moff            (h0_moff),
      .h0_lenfmt          (h0_lenfmt),
      .h0_seq             (h0_seq),
      .h0_end             (h0_end),
      .h0_own             (h0_own),
      .h0_same_session    (h0_same_session),
      .h0_unmatched       (h0_unmatched),
      .pair_ge_seq        (pair_ge_seq),
      .pair_ge_end        (pair_ge_end),
      .pair_offset        (pair_offset),
      .h1_valid           (h1_valid),
      .h1_live            (h1_live),
      .h1_fix             (h1_fix),
      .h1_cand            (h1_cand),
      .h1_cand_release    (h1_cand_release),
      .h1_cand_good       (h1_cand_good),
      .h1_cand_empty      (h1_cand_empty),
      .h1_cand_start      (h1_cand_start),
      .h1_cand_recovered  (h1_cand_recovered),
      .h1_cand_handle     (h1_cand_handle),
      .h1_cand_index      (h1_cand_index),
      .h1_kind            (h1_kind),
      .h1_channel         (h1_channel),
      .h1_session         (h1_session),
      .h1_seq             (h1_seq),
      .h1_count           (h1_count),
      .h1_end             (h1_end),
      .h1_plen            (h1_plen),
      .h1_poff            (h1_poff),
      .h1_time            (h1_time),
      .h1_tag             (h1_tag),
      .h1_own             (h1_own),
      .h1_own_bad         (h1_own_bad),
      .h1_top             (h1_top),
      .h1_moff            (h1_moff),
      .h1_lenfmt          (h1_lenfmt),
      .h1_same_session    (h1_same_session),
      .h1_unmatched       (h1_unmatched),
      .h1_pair_ge_seq     (h1_pair_ge_seq),
      .h1_pair_ge_end     (h1_pair_ge_end),
      .h1_pair_offset     (h1_pair_offset),
      .f1_valid           (f1_valid),
      .f1_bad             (f1_bad),
      .f1_tag             (f1_tag),
      .rec_valid          (rec_valid),
      .rec_tag            (rec_tag),
      .fc_hit             (fc_hit),
      .dec_direct         (dec_direct),
      .dec_set_record     (dec_set_record),
      .dec_cand_record    (dec_cand_record),
      .cand_line          (cand_line),
      .cand_tag           (cand_tag),
      .h1_epoch           (h1_epoch),
      .cand_record_line   (cand_record_line),
      .record_handle      (record_handle),
      .push_valid         (push_valid),
      .push_seq           (push_seq),
      .push_top           (push_top),
      .push_record        (push_record),
      .push_line          (push_line),
      .push_tag           (push_tag),
      .push_cancel        (push_cancel),
      .push_epoch         (push_epoch),
      .push_channel       (push_channel),
      .fc_bad_hit         (fc_bad_hit)
  );

  // STAGE 1: HEADERS
  hfh_arb_decide u_decide (
      .hdr_live        (h1_live),
      .hdr_kind        (h1_kind),
      .hdr_channel     (h1_channel),
      .hdr_same_channel(h1_same_channel),
      .hdr_seq         (h1_seq),
      .hdr_end         (h1_end),
      .hdr_own         (h1_own),
      .hdr_own_bad     (h1_own_bad),
      .hdr_same_session(h1_same_session),
      .hdr_unmatched   (h1_unmatched),
      .hdr_fix         (h1_fix),
      .hdr_cand        (h1_cand),
      .hdr_keep_ok     (keep_ok),
      .hdr_handle      (record_handle),
      .cand_release    (h1_cand_release),
      .cand_good       (h1_cand_good),
      .cand_empty      (h1_cand_empty),
      .cand_start      (h1_cand_start),
      .cand_open       (cand_open),
      .cand_index      (h1_cand_index),
      .cand_recovered  (h1_cand_recovered),
      .cand_divert     (divert_busy[0]),
      .fwd_ge_seq      (fwd_ge_seq),
      .fwd_ge_end      (fwd_ge_end),
      .fwd_offset      (fwd_offset),
      .fwd_expect      (fwd_expect),
      .restore_ge_seq  (restore_ge_seq),
      .restore_ge_end  (restore_ge_end),
      .restore_offset  (restore_offset),
      .restore_expect  (restore_expect),
      .pair_ge_seq     (h1_pair_ge_seq),
      .pair_ge_end     (h1_pair_ge_end),
      .pair_offset     (h1_pair_offset),
      .pair_d_ge_end   (pair_d_ge_end),
      .st_valid        (st_valid),
      .st_gap          (st_gap),
      .st_start        (st_start),
      .st_cur          (st_cur),
      .st_prev         (st_prev),
      .st_prev_ok      (st_prev_ok),
      .st_phase        (st_phase),
      .st_wait         (st_wait),
      .st_busy         (st_busy | divert_busy),
      .st_lane         (st_lane),
      .st_resetting    (st_resetting),
      .st_full         (st_full),
      .st_slot_eq      (st_slot_eq),
      .rec_valid       (rec_valid),
      .rec_channel     (rec_channel),
      .rec_handle      (rec_handle),
      .rec_deliver     (rec_deliver),
      .rec_hold        (rec_hold),
      .rec_first       (rec_first),
      .rec_gap         (rec_gap),
      .rec_start       (rec_start),
      .fc_hit          (fc_hit),
      .fc_bad          (restore_bad),
      .new_commit      (new_commit),
      .new_drop        (new_drop),
      .new_open        (new_open),
      .kept_channel    (kept_channel),
      .rec_shadowed    (rec_shadowed),
      .promote_open    (promote_open),
      .promote_drop    (promote_drop),
      .cand_stale      (cand_stale),
      .lost_end        (lost_end),
      .direct          (dec_direct),
      .first           (dec_first),
      .in_order        (dec_in_order),
      .held            (dec_held),
      .held_new        (dec_held_new),
      .held_empty      (dec_held_empty),
      .shadow          (dec_shadow),
      .winner          (dec_winner),
      .winner_line     (dec_winner_line),
      .advance         (dec_advance),
      .commit          (dec_commit),
      .set_record      (dec_set_record),
      .cand_record     (dec_cand_record),
      .cand_grant      (dec_cand_grant),
      .wait_start      (dec_wait_start),
      .switched        (dec_switched),
      .duplicate       (dec_duplicate),
      .old_session     (dec_old_session),
      .hold_drop       (dec_hold_drop),
      .reset_drop      (dec_reset_drop),
      .unmatched       (dec_unmatched),
      .heartbeat       (dec_heartbeat),
      .end_of_session  (dec_eos),
      .source          (dec_source),
      .out_seq         (dec_out_seq),
      .out_skip        (dec_out_skip),
      .out_flags       (dec_out_flags),
      .save_gap        (dec_save_gap),
      .save_start      (dec_save_start),
      .cancel_first    (dec_cancel_first),
      .sess_set        (dec_sess_set),
      .sess_cur        (dec_sess_cur),
      .sess_prev       (dec_sess_prev),
      .sess_prev_ok    (dec_sess_prev_ok),
      .sess_phase      (dec_sess_phase),
      .sess_wait       (dec_sess_wait)
  );

  // CHANNEL STATE
  hfh_arb_state #(
      .CHANNELS(CHANNELS)
  ) u_state (
      .clk               (clk),
      .rst_n             (rst_n),
      .clear             (clear),
      .read0_channel     (in_channel),
      .read0_session     (in_session),
      .read0_expect      (read0_expect),
      .read0_restore     (read0_restore),
      .read0_rx_channel  (rx_hdr_channel[0+:HFH_CH_W]),
      .read0_fix_channel (fix_hdr_channel),
      .read0_cand_channel(hold_cand_channel),
      .read0_fix_take    (fix_hdr_ready),
      .read0_cand_take   (hold_cand_ready),
      .read1_channel     (h1_channel),
      .read1_session     (h1_session),
      .read1_valid       (st_valid),
      .read1_gap         (st_gap),
      .read1_start       (st_start),
      .read1_cur         (st_cur),
      .read1_prev        (st_prev),
      .read1_prev_ok     (st_prev_ok),
      .read1_phase       (st_phase),
      .read1_wait        (st_wait),
      .read1_busy        (st_busy),
      .read1_lane        (st_lane),
      .read1_resetting   (st_resetting),
      .read1_full        (st_full),
      .read1_slot_eq     (st_slot_eq),
      .rec_valid         (rec_valid),
      .rec_channel       (rec_channel),
      .rec_tag           (rec_tag),
      .rec_handle        (rec_handle),
      .rec_deliver       (rec_deliver),
      .rec_hold          (rec_hold),
      .rec_first         (rec_first),
      .rec_cancel_first  (rec_cancel_first),
      .rec_end           (rec_end),
      .rec_restore       (rec_restore),
      .rec_time          (rec_time),
      .rec_gap           (rec_gap),
      .rec_start         (rec_start),
      .fc_hit            (fc_hit),
      .fc_bad            (restore_bad),
      .wr_channel        (h1_channel),
      .wr_direct         (dec_direct),
      .wr_fix            (h1_fix),
      .wr_commit         (dec_commit),
      .wr_set_record     (dec_set_record & ~cand_slot),
      .wr_first          (dec_first),
      .wr_advance        (dec_advance),
      .wr_wait_start     (dec_wait_start),
      .wr_sess_set       (dec_sess_set),
      .wr_sess_cur       (dec_sess_cur),
      .wr_sess_prev      (dec_sess_prev),
      .wr_sess_prev_ok   (dec_sess_prev_ok),
      .wr_sess_phase     (dec_sess_phase),
      .wr_sess_wait      (dec_sess_wait),
      .wr_end            (h1_end),
      .wr_session        (h1_session),
      .wr_tag            (h1_tag),
      .wr_time           (h1_time),
      .wr_cancel_first   (dec_cancel_first),
      .wr_restore        (dec_cancel_first),
      .wr_gap            (dec_save_gap),
      .wr_start          (dec_save_start),
      .wr_handle         (record_handle),
      .wr_cand           (h1_cand),
      .wr_cand_record    (cand_record_line),
      .wr_cand_tag       (cand_tag),
      .divert_apply      (divert_apply),
      .divert_channel    (divert_channel),
      .divert_value      (divert_value),
      .divert_gap        (divert_gap),
      .divert_first      (divert_first),
      .rec_shadowed      (rec_shadowed),
      .promote_drop      (promote_drop),
      .promote_fail      (promote_fail),
      .lost_drop         (lost_drop),
      .lost_drop_channel (lost_drop_channel),
      .lost_wake         (lost_wake),
      .lost_wake_channel (lost_wake_channel),
      .chan_promote      (chan_promote),
      .lost_channel      (hold_shadow_lost_channel),
      .lost_promote      (lost_promote),
      .divert_record     (divert_record),
      .new_commit        (new_commit),
      .new_drop          (new_drop),
      .kept_channel      (kept_channel),
      .kept_open         (kept_open),
      .msg_done_valid    (msg_done_valid),
      .msg_done_channel  (msg_done_channel),
      .chan_rst_valid    (chan_rst_valid),
      .chan_rst_channel  (chan_rst_channel),
      .chan_rst_busy     (chan_rst_busy),
      .chan_clear_valid  (arb_chan_clear_valid),
      .chan_clear_channel(arb_chan_clear_channel),
      .chan_count        (chan_count),
      .stat_channel      (stat_channel),
      .stat_expect       (stat_expect),
      .stat_state        (stat_state),
      .sess_rd_channel   (sess_rd_channel),
      .sess_rd_session   (sess_rd_session),
      .exp_channel       (hold_exp_channel),
      .exp_value         (arb_exp_value),
      .wake              (chan_wake)
  );

  generate
    if (CHANNELS < HFH_CHANNELS) begin : g_wake_pad
      assign arb_wake = {{(HFH_CHANNELS - CHANNELS) {1'b0}}, chan_wake | divert_wake};
      assign chan_promote_all = {{(HFH_CHANNELS - CHANNELS) {1'b0}}, chan_promote};
    end else begin : g_wake
      assign arb_wake = chan_wake | divert_wake;
      assign chan_promote_all = chan_promote;
    end
  endgenerate

  // KEPT PACKETS AND HANDLES
  // A slot keeps its packet for the hold store unless it is discarded.
  assign dec_keep  = dec_direct | dec_held | dec_shadow;
  assign cand_slot = {{(L - 1) {1'b0}}, h1_cand};

  hfh_arb_res u_res (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .clear                  (clear),
      .hold_hdl_valid         (hold_hdl_valid),
      .hold_hdl_handle        (hold_hdl_handle),
      .arb_dec_valid          (arb_dec_valid),
      .arb_dec_action         (arb_dec_action),
      .fix_dec_valid          (fix_dec_valid),
      .fix_dec_action         (fix_dec_action),
      .h1_valid               (h1_valid),
      .h1_fix                 (h1_fix),
      .h1_own                 (h1_own),
      .h1_own_bad             (h1_own_bad),
      .h1_tag                 (h1_tag),
      .h1_channel             (h1_channel),
      .h1_cand_handle         (h1_cand_handle),
      .h1_cand                (h1_cand),
      .h1_cand_good           (h1_cand_good),
      .f1_valid               (f1_valid),
      .f1_bad                 (f1_bad),
      .f1_tag                 (f1_tag),
      .rec_valid              (rec_valid),
      .rec_handle             (rec_handle),
      .rec_channel            (rec_channel),
      .rec_first              (rec_first),
      .rec_set                ((dec_set_record & ~cand_slot) | cand_record_line),
      .fc_hit                 (fc_hit),
      .dec_keep               (dec_keep),
      .dec_new                (dec_held_new),
      .dec_first_held         (dec_first & ~dec_direct),
      .dec_shadow             (dec_shadow),
      .dec_winner             (dec_winner),
      .dec_winner_line        (dec_winner_line),
      .keep_ok                (keep_ok),
      .cand_open              (cand_open),
      .cand_line              (cand_line),
      .cand_tag               (cand_tag),
      .cand_defer             (cand_defer),
      .new_commit             (new_commit),
      .new_drop               (new_drop),
      .new_open               (new_open),
      .kept_channel           (kept_channel),
      .kept_open              (kept_open),
      .shadow_dup             (shadow_dup),
      .rec_shadowed           (rec_shadowed),
      .promote_open           (promote_open),
      .promote_drop           (promote_drop),
      .promote_fail           (promote_fail),
      .hold_cand_valid        (hold_cand_valid),
      .hold_cand_ready        (hold_cand_ready),
      .hold_cand_channel      (hold_cand_channel),
      .cand_stale             (cand_stale),
      .hold_shadow_lost_valid (hold_shadow_lost_valid),
      .hold_shadow_lost_handle(hold_shadow_lost_handle),
      .hold_shadow_lost_channel(hold_shadow_lost_channel),
      .chan_promote           (chan_promote_all),
      .lost_promote           (lost_promote),
      .lost_drop              (lost_drop),
      .lost_drop_channel      (lost_drop_channel),
      .lost_end               (lost_end),
      .lost_wake              (lost_wake),
      .lost_wake_channel      (lost_wake_channel),
      .arb_dec_handle         (arb_dec_handle),
      .arb_dec_first          (arb_dec_first),
      .fix_dec_handle         (fix_dec_handle),
      .arb_res_valid          (arb_res_valid),
      .arb_res_bad            (arb_res_bad),
      .arb_res_handle         (arb_res_handle)
  );

  // ADMISSION REPORTS
  genvar gl;
  generate
    for (gl = 0; gl < L; gl = gl + 1) begin : g_push_gap
      assign push_gap[gl]   = dec_out_flags[gl*3];
      assign push_first[gl] = dec_out_flags[gl*3+1];
    end
  endgenerate

  hfh_arb_admit #(
      .CHANNELS(CHANNELS)
  ) u_admit (
      .clk               (clk),
      .rst_n             (rst_n),
      .clear             (clear),
      .push_valid        (push_valid),
      .push_seq          (push_seq),
      .push_top          (push_top),
      .push_record       (push_record),
      .push_line         (push_line),
      .push_tag          (push_tag),
      .push_cancel       (push_cancel),
      .push_epoch        (push_epoch),
      .push_channel      (push_channel),
      .push_skip         (dec_out_skip),
      .push_gap          (push_gap),
      .push_first        (push_first),
      .rec_valid         (rec_valid),
      .rec_channel       (rec_channel),
      .rec_tag           (rec_tag),
      .rec_deliver       (rec_deliver),
      .rec_hold          (rec_hold),
      .fc_hit            (fc_hit),
      .fc_bad_hit        (fc_bad_hit),
      .msg_admit_valid   (msg_admit_valid),
      .msg_admit_divert  (msg_admit_divert),
      .msg_admit_index   (msg_admit_index),
      .msg_admit_follow  (msg_admit_follow),
      .chan_clear_valid  (arb_chan_clear_valid),
      .chan_clear_channel(arb_chan_clear_channel),
      .stage0_valid      (in_valid),
      .stage0_channel    (in_channel),
      .stage1_valid      (h1_valid | h1_live),
      .check_valid       (f1_valid),
      .read_channel      (h1_channel),
      .divert_busy       (divert_busy),
      .divert_wake       (divert_wake),
      .divert_apply      (divert_apply),
      .divert_channel    (divert_channel),
      .divert_value      (divert_value),
      .divert_gap        (divert_gap),
      .divert_first      (divert_first),
      .divert_record     (divert_record),
      .toggle_valid      (divert_toggle),
      .keep              (record_keep),
      .report_channel    (admit_report_channel),
      .retire_order_error(admit_order_error),
      .queue_empty       (admit_empty),
      .queue_full        (admit_full)
  );

  // DIVERSION EPOCHS
  hfh_arb_epoch #(
      .CHANNELS(CHANNELS)
  ) u_epoch (
      .clk               (clk),
      .rst_n             (rst_n),
      .clear             (clear),
      .read_channel      (h1_channel),
      .read_epoch        (h1_epoch),
      .toggle_valid      (divert_toggle),
      .toggle_channel    (divert_channel),
      .chan_clear_valid  (arb_chan_clear_valid),
      .chan_clear_channel(arb_chan_clear_channel)
  );

  // STAGE 2: OUTPUTS
  hfh_arb_out u_out (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .h1_valid(h1_valid),
      .h1_channel(h1_channel),
      .h1_count(h1_count),
      .h1_end(h1_end),
      .h1_plen(h1_plen),
      .h1_poff(h1_poff),
      .h1_time(h1_time),
      .h1_top(h1_top),
      .h1_moff(h1_moff),
      .h1_lenfmt(h1_lenfmt),
      .h1_own(h1_own),
      .h1_own_bad(h1_own_bad),
      .h1_cand(h1_cand),
      .h1_cand_handle(h1_cand_handle),
      .fc_hit(fc_hit),
      .f1_bad(f1_bad),
      .rec_deliver(rec_deliver),
      .rec_channel(rec_channel),
      .rec_cancel_first(rec_cancel_first),
      .rec_end(rec_end),
      .rec_time(rec_time),
      .dec_direct(dec_direct),
      .dec_held(dec_held),
      .dec_held_empty(dec_held_empty),
      .dec_shadow(dec_shadow),
      .dec_winner(dec_winner),
      .shadow_dup(shadow_dup),
      .dec_cand_grant(dec_cand_grant),
      .cand_defer(cand_defer),
      .h1_epoch(h1_epoch),
      .dec_out_seq(dec_out_seq),
      .dec_out_skip(dec_out_skip),
      .dec_out_flags(dec_out_flags),
      .dec_cancel_first(dec_cancel_first),
      .dec_duplicate(dec_duplicate),
      .dec_old_session(dec_old_session),
      .dec_switched(dec_switched),
      .dec_hold_drop(dec_hold_drop),
      .dec_heartbeat(dec_heartbeat),
      .dec_eos(dec_eos),
      .dec_reset_drop(dec_reset_drop),
      .dec_unmatched(dec_unmatched),
      .arb_dec_valid(arb_dec_valid),
      .arb_dec_action(arb_dec_action),
      .arb_dec_channel(arb_dec_channel),
      .arb_dec_seq(arb_dec_seq),
      .arb_dec_skip(arb_dec_skip),
      .arb_dec_count(arb_dec_count),
      .arb_dec_plen(arb_dec_plen),
      .arb_dec_poff(arb_dec_poff),
      .arb_dec_moff(arb_dec_moff),
      .arb_dec_lenfmt(arb_dec_lenfmt),
      .arb_dec_seqw(arb_dec_seqw),
      .arb_dec_time(arb_dec_time),
      .arb_dec_flags(arb_dec_flags),
      .arb_dec_epoch(arb_dec_epoch),
      .arb_chk_valid(arb_chk_valid),
      .arb_chk_bad(arb_chk_bad),
      .arb_chk_channel(arb_chk_channel),
      .arb_chk_first(arb_chk_first),
      .arb_chk_end(arb_chk_end),
      .arb_chk_time(arb_chk_time),
      .arb_grant_valid(arb_grant_valid),
      .arb_grant_action(arb_grant_action),
      .arb_grant_handle(arb_grant_handle),
      .arb_grant_seq(arb_grant_seq),
      .arb_grant_skip(arb_grant_skip),
      .arb_grant_flags(arb_grant_flags),
      .arb_grant_winner(arb_grant_winner),
      .arb_dec_winner(arb_dec_winner),
      .arb_event(arb_event),
      .arb_fx_event(arb_fx_event),
      .h1_fix(h1_fix),
      .fix_dec_valid(fix_dec_valid),
      .fix_dec_action(fix_dec_action),
      .fix_dec_channel(fix_dec_channel),
      .fix_dec_seq(fix_dec_seq),
      .fix_dec_skip(fix_dec_skip),
      .fix_dec_count(fix_dec_count),
      .fix_dec_plen(fix_dec_plen),
      .fix_dec_poff(fix_dec_poff),
      .fix_dec_moff(fix_dec_moff),
      .fix_dec_lenfmt(fix_dec_lenfmt),
      .fix_dec_seqw(fix_dec_seqw),
      .fix_dec_time(fix_dec_time),
      .fix_dec_flags(fix_dec_flags),
      .fix_dec_winner(fix_dec_winner),
      .fix_chk_valid(fix_chk_valid),
      .fix_chk_bad(fix_chk_bad),
      .fix_chk_channel(fix_chk_channel),
      .fix_chk_first(fix_chk_first),
      .fix_chk_end(fix_chk_end),
      .fix_chk_time(fix_chk_time)
  );

endmodule
