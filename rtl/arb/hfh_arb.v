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
    fix_chk_time
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hfh_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Channels kept in state; smaller only for formal runs
  parameter integer CHANNELS = HFH_CHANNELS;

  localparam L = HFH_LINES;
  localparam PAIRS = HFH_LINES - 1;
  localparam SRC_W = 3;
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
  output reg fix_chk_valid;
  output wire fix_chk_bad;
  output reg [HFH_CH_W-1:0] fix_chk_channel;
  output reg [HFH_SEQ_W-1:0] fix_chk_first;
  output reg [HFH_SEQ_W-1:0] fix_chk_end;
  output reg [HFH_TS_W-1:0] fix_chk_time;

  // FIFTH SOURCE
  // A rebuilt packet's header takes slot 0 in a cycle with no line header, so it goes
  // through the same compares and forwarding as a line header. Its check is good at once,
  // so it leaves no pending-winner record. It is refused while the synchronized reset is
  // low, because a header taken then is never decided.
  wire fix_take = rst_n && fix_hdr_valid && !(|rx_hdr_valid) && !quiesce && !clear;
  wire [L-1:0] fix_slot = {{(L - 1) {1'b0}}, fix_take};
  wire [L-1:0] in_valid = rx_hdr_valid | fix_slot;
  wire [L*HFH_KIND_W-1:0] in_kind = fix_take ?
      {rx_hdr_kind[L*HFH_KIND_W-1:HFH_KIND_W], fix_hdr_kind} : rx_hdr_kind;
  wire [L*HFH_CH_W-1:0] in_channel = fix_take ?
      {rx_hdr_channel[L*HFH_CH_W-1:HFH_CH_W], fix_hdr_channel} : rx_hdr_channel;
  wire [L*HFH_SESS_W-1:0] in_session = fix_take ?
      {rx_hdr_session[L*HFH_SESS_W-1:HFH_SESS_W], fix_hdr_session} : rx_hdr_session;
  wire [L*HFH_SEQ_W-1:0] in_seq = fix_take ?
      {rx_hdr_seq[L*HFH_SEQ_W-1:HFH_SEQ_W], fix_hdr_seq} : rx_hdr_seq;
  wire [L*HFH_CNT_W-1:0] in_count = fix_take ?
      {rx_hdr_count[L*HFH_CNT_W-1:HFH_CNT_W], fix_hdr_count} : rx_hdr_count;
  wire [L*HFH_PLEN_W-1:0] in_plen = fix_take ?
      {rx_hdr_plen[L*HFH_PLEN_W-1:HFH_PLEN_W], fix_hdr_plen} : rx_hdr_plen;
  wire [L*HFH_POFF_W-1:0] in_poff = fix_take ?
      {rx_hdr_poff[L*HFH_POFF_W-1:HFH_POFF_W], {HFH_POFF_W{1'b0}}} : rx_hdr_poff;
  wire [L*HFH_TS_W-1:0] in_time = fix_take ?
      {rx_hdr_time[L*HFH_TS_W-1:HFH_TS_W], fix_hdr_time} : rx_hdr_time;
  wire [L-1:0] in_fc_valid = rx_fc_valid & ~fix_slot;  // a rebuilt packet has no own check

  assign fix_hdr_ready = fix_take;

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
  reg [L-1:0] h1_valid;
  reg [L-1:0] h1_live;
  reg h1_fix;  // slot 0 holds a rebuilt packet
  reg [L*HFH_KIND_W-1:0] h1_kind;
  reg [L*HFH_CH_W-1:0] h1_channel;
  reg [L*HFH_SESS_W-1:0] h1_session;
  reg [L*HFH_SEQ_W-1:0] h1_seq;
  reg [L*HFH_CNT_W-1:0] h1_count;
  reg [L*HFH_SEQ_W-1:0] h1_end;
  reg [L*HFH_PLEN_W-1:0] h1_plen;
  reg [L*HFH_POFF_W-1:0] h1_poff;
  reg [L*HFH_TS_W-1:0] h1_time;
  reg [L*HFH_TAG_W-1:0] h1_tag;
  reg [L-1:0] h1_own;
  reg [L-1:0] h1_own_bad;
  reg [L*3-1:0] h1_top;
  reg [L*HFH_MOFF_W-1:0] h1_moff;
  reg [L*4-1:0] h1_lenfmt;
  reg [L*PAIRS-1:0] h1_same_session;
  reg [L-1:0] h1_unmatched;
  reg [L*PAIRS-1:0] h1_pair_ge_seq;
  reg [L*PAIRS-1:0] h1_pair_ge_end;
  reg [L*PAIRS*HFH_SKIP_W-1:0] h1_pair_offset;
  reg [L-1:0] h1_fwd_ge_seq;
  reg [L-1:0] h1_fwd_ge_end;
  reg [L*HFH_SKIP_W-1:0] h1_fwd_offset;
  reg [L*HFH_SEQ_W-1:0] h1_fwd_expect;
  reg [L-1:0] h1_restore_ge_seq;
  reg [L-1:0] h1_restore_ge_end;
  reg [L*HFH_SKIP_W-1:0] h1_restore_offset;
  reg [L*HFH_SEQ_W-1:0] h1_restore_expect;
  reg [L-1:0] f1_valid;  // frame checks other than a header's own
  reg [L-1:0] f1_bad;
  reg [L*HFH_TAG_W-1:0] f1_tag;

  // STATE READS AND RECORDS
  wire [L*HFH_SEQ_W-1:0] read0_expect;
  wire [L*HFH_SEQ_W-1:0] read0_restore;
  wire [L-1:0] st_valid;
  wire [L-1:0] st_gap;
  wire [L*SLOT_W-1:0] st_cur;
  wire [L*SLOT_W-1:0] st_prev;
  wire [L-1:0] st_prev_ok;
  wire [L-1:0] st_busy;
  wire [L*HFH_LANE_W-1:0] st_lane;
  wire [L-1:0] st_resetting;
  wire [L*3-1:0] st_slot_eq;
  wire [L-1:0] rec_valid;
  wire [L*HFH_CH_W-1:0] rec_channel;
  wire [L*HFH_TAG_W-1:0] rec_tag;
  wire [L-1:0] rec_deliver;
  wire [L-1:0] rec_first;
  wire [L-1:0] rec_switch;
  wire [L*HFH_SEQ_W-1:0] rec_cancel_first;
  wire [L*HFH_SEQ_W-1:0] rec_end;
  wire [L*HFH_TS_W-1:0] rec_time;
  wire [L*SLOT_W-1:0] rec_prev_slot;
  wire [L-1:0] rec_prev_ok;
  wire [L-1:0] rec_gap;

  // Read only by the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [L*HFH_SEQ_W-1:0] rec_restore;
  wire [CHANNELS*PKT_W-1:0] chan_count;
  wire [L-1:0] dec_in_order;
  wire [L-1:0] dec_gap_direct;
  /* verilator lint_on UNUSEDSIGNAL */

  // STAGE 1 DECISIONS
  wire [L-1:0] dec_direct;
  wire [L-1:0] dec_first;
  wire [L-1:0] dec_switch;
  wire [L-1:0] dec_advance;
  wire [L-1:0] dec_commit;
  wire [L-1:0] dec_set_record;
  wire [L-1:0] dec_duplicate;
  wire [L-1:0] dec_old_session;
  wire [L-1:0] dec_hold_drop;
  wire [L-1:0] dec_reset_drop;
  wire [L-1:0] dec_unmatched;
  wire [L-1:0] dec_heartbeat;
  wire [L-1:0] dec_eos;
  wire [L*SRC_W-1:0] dec_source;
  wire [L*HFH_SEQ_W-1:0] dec_expect_before;
  wire [L*HFH_SEQ_W-1:0] dec_out_seq;
  wire [L*HFH_SKIP_W-1:0] dec_out_skip;
  wire [L*3-1:0] dec_out_flags;
  wire [L*SLOT_W-1:0] dec_new_slot;
  wire [L*SLOT_W-1:0] dec_save_prev_slot;
  wire [L-1:0] dec_save_prev_ok;
  wire [L-1:0] dec_save_gap;
  wire [L*HFH_SEQ_W-1:0] dec_cancel_first;
  reg [L-1:0] fc_hit;

  // STAGE 0: COMPARES AND FORWARDING
  wire [L-1:0] fwd_ge_seq;
  wire [L-1:0] fwd_ge_end;
  wire [L*HFH_SKIP_W-1:0] fwd_offset;
  wire [L*HFH_SEQ_W-1:0] fwd_expect;
  wire [L-1:0] restore_ge_seq;
  wire [L-1:0] restore_ge_end;
  wire [L*HFH_SKIP_W-1:0] restore_offset;
  wire [L*HFH_SEQ_W-1:0] restore_expect;
  wire [L*PAIRS-1:0] pair_ge_seq;
  wire [L*PAIRS-1:0] pair_ge_end;
  wire [L*PAIRS*HFH_SKIP_W-1:0] pair_offset;

  hfh_arb_forward u_forward (
      .read0_expect  (read0_expect),
      .read0_restore (read0_restore),
      .hdr_channel   (in_channel),
      .h0_seq        (h0_seq),
      .h0_count      (h0_count),
      .h0_top        (h0_top),
      .h1_channel    (h1_channel),
      .h1_end        (h1_end),
      .fc_hit        (fc_hit),
      .f1_bad        (f1_bad),
      .rec_first     (rec_first),
      .rec_channel   (rec_channel),
      .dec_commit    (dec_commit),
      .dec_set_record(dec_set_record),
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
      .pair_offset   (pair_offset)
  );

  // STAGE 1 REGISTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      h1_valid <= {L{1'b0}};
      h1_live  <= {L{1'b0}};
      h1_fix   <= 1'b0;
      h1_own   <= {L{1'b0}};
      f1_valid <= {L{1'b0}};
    end else if (clear) begin
      h1_valid <= {L{1'b0}};
      h1_live  <= {L{1'b0}};
      h1_fix   <= 1'b0;
      h1_own   <= {L{1'b0}};
      f1_valid <= {L{1'b0}};
    end else begin
      h1_valid <= rx_hdr_valid;
      h1_live  <= in_valid & {L{~quiesce}};
      h1_fix   <= fix_take;
      h1_own   <= h0_own;
      f1_valid <= rx_fc_valid & ~h0_own;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      h1_kind <= {(L * HFH_KIND_W) {1'b0}};
      h1_channel <= {(L * HFH_CH_W) {1'b0}};
      h1_session <= {(L * HFH_SESS_W) {1'b0}};
      h1_seq <= {(L * HFH_SEQ_W) {1'b0}};
      h1_count <= {(L * HFH_CNT_W) {1'b0}};
      h1_end <= {(L * HFH_SEQ_W) {1'b0}};
      h1_plen <= {(L * HFH_PLEN_W) {1'b0}};
      h1_poff <= {(L * HFH_POFF_W) {1'b0}};
      h1_time <= {(L * HFH_TS_W) {1'b0}};
      h1_tag <= {(L * HFH_TAG_W) {1'b0}};
      h1_own_bad <= {L{1'b0}};
      h1_top <= {(L * 3) {1'b0}};
      h1_moff <= {(L * HFH_MOFF_W) {1'b0}};
      h1_lenfmt <= {(L * 4) {1'b0}};
      h1_same_session <= {(L * PAIRS) {1'b0}};
      h1_unmatched <= {L{1'b0}};
      h1_pair_ge_seq <= {(L * PAIRS) {1'b0}};
      h1_pair_ge_end <= {(L * PAIRS) {1'b0}};
      h1_pair_offset <= {(L * PAIRS * HFH_SKIP_W) {1'b0}};
      h1_fwd_ge_seq <= {L{1'b0}};
      h1_fwd_ge_end <= {L{1'b0}};
      h1_fwd_offset <= {(L * HFH_SKIP_W) {1'b0}};
      h1_fwd_expect <= {(L * HFH_SEQ_W) {1'b0}};
      h1_restore_ge_seq <= {L{1'b0}};
      h1_restore_ge_end <= {L{1'b0}};
      h1_restore_offset <= {(L * HFH_SKIP_W) {1'b0}};
      h1_restore_expect <= {(L * HFH_SEQ_W) {1'b0}};
      f1_bad <= {L{1'b0}};
      f1_tag <= {(L * HFH_TAG_W) {1'b0}};
    end else begin
      h1_kind <= in_kind;
      h1_channel <= in_channel;
      h1_session <= in_session;
      h1_seq <= h0_seq;
      h1_count <= in_count;
      h1_end <= h0_end;
      h1_plen <= in_plen;
      h1_poff <= in_poff;
      h1_time <= in_time;
      h1_tag <= rx_hdr_tag;
      h1_own_bad <= rx_fc_bad;
      h1_top <= h0_top;
      h1_moff <= h0_moff;
      h1_lenfmt <= h0_lenfmt;
      h1_same_session <= h0_same_session;
      h1_unmatched <= h0_unmatched;
      h1_pair_ge_seq <= pair_ge_seq;
      h1_pair_ge_end <= pair_ge_end;
      h1_pair_offset <= pair_offset;
      h1_fwd_ge_seq <= fwd_ge_seq;
      h1_fwd_ge_end <= fwd_ge_end;
      h1_fwd_offset <= fwd_offset;
      h1_fwd_expect <= fwd_expect;
      h1_restore_ge_seq <= restore_ge_seq;
      h1_restore_ge_end <= restore_ge_end;
      h1_restore_offset <= restore_offset;
      h1_restore_expect <= restore_expect;
      f1_bad <= rx_fc_bad;
      f1_tag <= rx_fc_tag;
    end
  end

  // STAGE 1: FRAME CHECKS
  always @* begin : b_fc_match
    integer l;

    for (l = 0; l < L; l = l + 1) begin
      fc_hit[l] = f1_valid[l] && rec_valid[l] &&
          (rec_tag[l*HFH_TAG_W+:HFH_TAG_W] == f1_tag[l*HFH_TAG_W+:HFH_TAG_W]);
    end
  end

  // STAGE 1: HEADERS
  hfh_arb_decide u_decide (
      .hdr_live        (h1_live),
      .hdr_kind        (h1_kind),
      .hdr_channel     (h1_channel),
      .hdr_seq         (h1_seq),
      .hdr_end         (h1_end),
      .hdr_own         (h1_own),
      .hdr_own_bad     (h1_own_bad),
      .hdr_same_session(h1_same_session),
      .hdr_unmatched   (h1_unmatched),
      .hdr_fix         (h1_fix),
      .fwd_ge_seq      (h1_fwd_ge_seq),
      .fwd_ge_end      (h1_fwd_ge_end),
      .fwd_offset      (h1_fwd_offset),
      .fwd_expect      (h1_fwd_expect),
      .restore_ge_seq  (h1_restore_ge_seq),
      .restore_ge_end  (h1_restore_ge_end),
      .restore_offset  (h1_restore_offset),
      .restore_expect  (h1_restore_expect),
      .pair_ge_seq     (h1_pair_ge_seq),
      .pair_ge_end     (h1_pair_ge_end),
      .pair_offset     (h1_pair_offset),
      .st_valid        (st_valid),
      .st_gap          (st_gap),
      .st_cur          (st_cur),
      .st_prev         (st_prev),
      .st_prev_ok      (st_prev_ok),
      .st_busy         (st_busy),
      .st_lane         (st_lane),
      .st_resetting    (st_resetting),
      .st_slot_eq      (st_slot_eq),
      .rec_valid       (rec_valid),
      .rec_channel     (rec_channel),
      .rec_first       (rec_first),
      .rec_switch      (rec_switch),
      .rec_prev_slot   (rec_prev_slot),
      .rec_prev_ok     (rec_prev_ok),
      .rec_gap         (rec_gap),
      .fc_hit          (fc_hit),
      .fc_bad          (f1_bad),
      .direct          (dec_direct),
      .first           (dec_first),
      .new_session     (dec_switch),
      .in_order        (dec_in_order),
      .gap_direct      (dec_gap_direct),
      .advance         (dec_advance),
      .commit          (dec_commit),
      .set_record      (dec_set_record),
      .duplicate       (dec_duplicate),
      .old_session     (dec_old_session),
      .hold_drop       (dec_hold_drop),
      .reset_drop      (dec_reset_drop),
      .unmatched       (dec_unmatched),
      .heartbeat       (dec_heartbeat),
      .end_of_session  (dec_eos),
      .source          (dec_source),
      .expect_before   (dec_expect_before),
      .out_seq         (dec_out_seq),
      .out_skip        (dec_out_skip),
      .out_flags       (dec_out_flags),
      .new_slot        (dec_new_slot),
      .save_prev_slot  (dec_save_prev_slot),
      .save_prev_ok    (dec_save_prev_ok),
      .save_gap        (dec_save_gap),
      .cancel_first    (dec_cancel_first)
  );

  // CHANNEL STATE
  hfh_arb_state #(
      .CHANNELS(CHANNELS)
  ) u_state (
      .clk               (clk),
      .rst_n             (rst_n),
      .clear             (clear),
      .read0_channel     (in_channel),
      .read0_expect      (read0_expect),
      .read0_restore     (read0_restore),
      .read1_channel     (h1_channel),
      .read1_session     (h1_session),
      .read1_valid       (st_valid),
      .read1_gap         (st_gap),
      .read1_cur         (st_cur),
      .read1_prev        (st_prev),
      .read1_prev_ok     (st_prev_ok),
      .read1_busy        (st_busy),
      .read1_lane        (st_lane),
      .read1_resetting   (st_resetting),
      .read1_slot_eq     (st_slot_eq),
      .rec_valid         (rec_valid),
      .rec_channel       (rec_channel),
      .rec_tag           (rec_tag),
      .rec_deliver       (rec_deliver),
      .rec_first         (rec_first),
      .rec_switch        (rec_switch),
      .rec_cancel_first  (rec_cancel_first),
      .rec_end           (rec_end),
      .rec_restore       (rec_restore),
      .rec_time          (rec_time),
      .rec_prev_slot     (rec_prev_slot),
      .rec_prev_ok       (rec_prev_ok),
      .rec_gap           (rec_gap),
      .fc_hit            (fc_hit),
      .fc_bad            (f1_bad),
      .wr_channel        (h1_channel),
      .wr_direct         (dec_direct),
      .wr_fix            (h1_fix),
      .wr_commit         (dec_commit),
      .wr_set_record     (dec_set_record),
      .wr_first          (dec_first),
      .wr_switch         (dec_switch),
      .wr_advance        (dec_advance),
      .wr_slot           (dec_new_slot),
      .wr_end            (h1_end),
      .wr_session        (h1_session),
      .wr_tag            (h1_tag),
      .wr_time           (h1_time),
      .wr_cancel_first   (dec_cancel_first),
      .wr_restore        (dec_expect_before),
      .wr_prev_slot      (dec_save_prev_slot),
      .wr_prev_ok        (dec_save_prev_ok),
      .wr_gap            (dec_save_gap),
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
      .sess_rd_session   (sess_rd_session)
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
      .fc_hit(fc_hit),
      .f1_bad(f1_bad),
      .rec_deliver(rec_deliver),
      .rec_channel(rec_channel),
      .rec_cancel_first(rec_cancel_first),
      .rec_end(rec_end),
      .rec_time(rec_time),
      .dec_direct(dec_direct),
      .dec_out_seq(dec_out_seq),
      .dec_out_skip(dec_out_skip),
      .dec_out_flags(dec_out_flags),
      .dec_cancel_first(dec_cancel_first),
      .dec_duplicate(dec_duplicate),
      .dec_old_session(dec_old_session),
      .dec_switch(dec_switch),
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
      .arb_chk_valid(arb_chk_valid),
      .arb_chk_bad(arb_chk_bad),
      .arb_chk_channel(arb_chk_channel),
      .arb_chk_first(arb_chk_first),
      .arb_chk_end(arb_chk_end),
      .arb_chk_time(arb_chk_time),
      .arb_event(arb_event),
      .arb_fx_event(arb_fx_event)
  );

  // STAGE 2: REBUILT PACKETS
  // The fix lane's decision is slot 0's registered decision, and its check result, good
  // because the packet passed its CRC, follows one cycle later.
  reg fix_dec_valid_q;
  reg [HFH_SEQ_W-1:0] fix_end_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fix_dec_valid_q <= 1'b0;
      fix_chk_valid   <= 1'b0;
    end else if (clear) begin
      fix_dec_valid_q <= 1'b0;
      fix_chk_valid   <= 1'b0;
    end else begin
      fix_dec_valid_q <= h1_fix;
      fix_chk_valid   <= fix_dec_valid_q && fix_dec_action == HFH_ACT_DIRECT;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fix_end_q <= {HFH_SEQ_W{1'b0}};
      fix_chk_channel <= {HFH_CH_W{1'b0}};
      fix_chk_first <= {HFH_SEQ_W{1'b0}};
      fix_chk_end <= {HFH_SEQ_W{1'b0}};
      fix_chk_time <= {HFH_TS_W{1'b0}};
    end else begin
      fix_end_q <= h1_end[HFH_SEQ_W-1:0];
      fix_chk_channel <= fix_dec_channel;
      fix_chk_first <= fix_dec_seq;
      fix_chk_end <= fix_end_q;
      fix_chk_time <= fix_dec_time;
    end
  end

  assign fix_dec_valid = fix_dec_valid_q;
  assign fix_dec_action = arb_dec_action[HFH_ACT_W-1:0];
  assign fix_dec_handle = {HFH_HANDLE_W{1'b0}};
  assign fix_dec_channel = arb_dec_channel[HFH_CH_W-1:0];
  assign fix_dec_seq = arb_dec_seq[HFH_SEQ_W-1:0];
  assign fix_dec_skip = arb_dec_skip[HFH_SKIP_W-1:0];
  assign fix_dec_count = arb_dec_count[HFH_CNT_W-1:0];
  assign fix_dec_plen = arb_dec_plen[HFH_PLEN_W-1:0];
  assign fix_dec_poff = arb_dec_poff[HFH_POFF_W-1:0];
  assign fix_dec_moff = arb_dec_moff[HFH_MOFF_W-1:0];
  assign fix_dec_lenfmt = arb_dec_lenfmt[3:0];
  assign fix_dec_seqw = arb_dec_seqw[3:0];
  assign fix_dec_time = arb_dec_time[HFH_TS_W-1:0];
  assign fix_dec_flags = arb_dec_flags[2:0];
  assign fix_chk_bad = 1'b0;

endmodule
