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
    arb_event
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hfh_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Channels kept in state; smaller only for formal runs
  parameter integer CHANNELS = HFH_CHANNELS;

  localparam L = HFH_LINES;
  localparam PAIRS = HFH_LINES - 1;
  localparam CANDS = 6 + PAIRS;  // stored E, restore, four stage 1 ends, earlier headers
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
  output reg [L-1:0] arb_dec_valid;
  output reg [L*HFH_ACT_W-1:0] arb_dec_action;
  output reg [L*HFH_CH_W-1:0] arb_dec_channel;
  output reg [L*HFH_SEQ_W-1:0] arb_dec_seq;
  output reg [L*HFH_SKIP_W-1:0] arb_dec_skip;
  output reg [L*HFH_CNT_W-1:0] arb_dec_count;
  output reg [L*HFH_PLEN_W-1:0] arb_dec_plen;
  output reg [L*HFH_POFF_W-1:0] arb_dec_poff;
  output reg [L*HFH_MOFF_W-1:0] arb_dec_moff;
  output reg [L*4-1:0] arb_dec_lenfmt;
  output reg [L*4-1:0] arb_dec_seqw;
  output reg [L*HFH_TS_W-1:0] arb_dec_time;
  output reg [L*3-1:0] arb_dec_flags;

  // CHECK RESULTS
  output reg [L-1:0] arb_chk_valid;
  output reg [L-1:0] arb_chk_bad;
  output reg [L*HFH_CH_W-1:0] arb_chk_channel;
  output reg [L*HFH_SEQ_W-1:0] arb_chk_first;
  output reg [L*HFH_SEQ_W-1:0] arb_chk_end;
  output reg [L*HFH_TS_W-1:0] arb_chk_time;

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
  output reg [HFH_AM_EV_N*HFH_EV_CNT_W-1:0] arb_event;


  // STAGE 0: FIELDS AND PROFILE
  reg [L*HFH_CH_W-1:0] h0_channel;
  reg [L*3-1:0] h0_top;  // sequence width in bytes minus one
  reg [L*HFH_MOFF_W-1:0] h0_moff;
  reg [L*4-1:0] h0_lenfmt;
  reg [L*HFH_SEQ_W-1:0] h0_seq;
  reg [L*HFH_CNT_W-1:0] h0_count;  // zero for heartbeats and end of session
  reg [L*HFH_SEQ_W-1:0] h0_end;
  reg [L-1:0] h0_own;
  reg [L*PAIRS-1:0] h0_same_session;
  reg [HFH_PROF_IDX_W-1:0] prof_index;
  reg [HFH_PROF_W-1:0] prof_fields;
  reg [3:0] seq_bytes;
  reg [HFH_SEQ_W-1:0] seq_mask;
  reg [HFH_KIND_W-1:0] kind;

  always @* begin : b_fields
    integer i;
    integer k;
    integer p;
    integer c;

    h0_channel = rx_hdr_channel;
    h0_top = {(L * 3) {1'b0}};
    h0_moff = {(L * HFH_MOFF_W) {1'b0}};
    h0_lenfmt = {(L * 4) {1'b0}};
    h0_seq = {(L * HFH_SEQ_W) {1'b0}};
    h0_count = {(L * HFH_CNT_W) {1'b0}};
    h0_end = {(L * HFH_SEQ_W) {1'b0}};
    h0_own = {L{1'b0}};
    h0_same_session = {(L * PAIRS) {1'b0}};
    prof_index = {HFH_PROF_IDX_W{1'b0}};
    prof_fields = {HFH_PROF_W{1'b0}};
    seq_bytes = 4'd0;
    seq_mask = {HFH_SEQ_W{1'b0}};
    kind = {HFH_KIND_W{1'b0}};
    for (i = 0; i < L; i = i + 1) begin
      prof_index = {HFH_PROF_IDX_W{1'b0}};
      for (c = 0; c < CHANNELS; c = c + 1) begin
        if (rx_hdr_channel[i*HFH_CH_W+:HFH_CH_W] == c[HFH_CH_W-1:0]) begin
          prof_index = chan_prof[c*HFH_PROF_IDX_W+:HFH_PROF_IDX_W];
        end
      end
      prof_fields = {HFH_PROF_W{1'b0}};
      for (p = 0; p < HFH_PROFILES; p = p + 1) begin
        if (prof_index == p[HFH_PROF_IDX_W-1:0]) begin
          prof_fields = prof[p*HFH_PROF_W+:HFH_PROF_W];
        end
      end

      // A width outside 1 to 8 bytes is taken as 8 bytes.
      seq_bytes = prof_fields[HFH_PF_SEQ_W+:4];
      if (seq_bytes == 4'd0 || seq_bytes > 4'd8) begin
        h0_top[i*3+:3] = 3'd7;
      end else begin
        h0_top[i*3+:3] = seq_bytes[2:0] - 3'd1;
      end
      seq_mask = {HFH_SEQ_W{1'b1}} >> {3'd7 - h0_top[i*3+:3], 3'b000};
      h0_moff[i*HFH_MOFF_W+:HFH_MOFF_W] = prof_fields[HFH_PF_MSG_OFF+:HFH_MOFF_W];
      h0_lenfmt[i*4+:4] = {
        prof_fields[HFH_PF_LEN_INCL], prof_fields[HFH_PF_LEN_LE], prof_fields[HFH_PF_LEN_W+:2]
      };

      kind = rx_hdr_kind[i*HFH_KIND_W+:HFH_KIND_W];
      if (kind != HFH_KIND_HEARTBEAT && kind != HFH_KIND_EOS) begin
        h0_count[i*HFH_CNT_W+:HFH_CNT_W] = rx_hdr_count[i*HFH_CNT_W+:HFH_CNT_W];
      end
      h0_seq[i*HFH_SEQ_W+:HFH_SEQ_W] = rx_hdr_seq[i*HFH_SEQ_W+:HFH_SEQ_W] & seq_mask;
      h0_end[i*HFH_SEQ_W+:HFH_SEQ_W] = (rx_hdr_seq[i*HFH_SEQ_W+:HFH_SEQ_W] +
          {{(HFH_SEQ_W - HFH_CNT_W) {1'b0}}, h0_count[i*HFH_CNT_W+:HFH_CNT_W]}) & seq_mask;

      h0_own[i] = rx_hdr_valid[i] && rx_fc_valid[i] &&
          (rx_fc_tag[i*HFH_TAG_W+:HFH_TAG_W] == rx_hdr_tag[i*HFH_TAG_W+:HFH_TAG_W]);

      for (k = 0; k < i; k = k + 1) begin
        h0_same_session[i*PAIRS+k] = rx_hdr_session[i*HFH_SESS_W+:HFH_SESS_W] ==
            rx_hdr_session[k*HFH_SESS_W+:HFH_SESS_W];
      end
    end
  end

  // STAGE 1 REGISTERS
  reg [L-1:0] h1_valid;
  reg [L-1:0] h1_live;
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

  // STAGE 0 COMPARES
  // Each header is compared with every value its E can take by the time it is decided:
  // the stored E, the restore value of the channel's pending winner, the ends of the four
  // headers now in stage 1 and the ends of the earlier headers of its own cycle.
  wire [L*CANDS-1:0] cmp_ge_seq;
  wire [L*CANDS-1:0] cmp_ge_end;
  wire [L*CANDS*HFH_SKIP_W-1:0] cmp_offset;

  genvar gi;
  genvar gc;
  generate
    for (gi = 0; gi < L; gi = gi + 1) begin : g_line
      for (gc = 0; gc < CANDS; gc = gc + 1) begin : g_cand
        if (gc < 6 + gi) begin : g_used
          wire [HFH_SEQ_W-1:0] cand_base;
          wire [HFH_CNT_W-1:0] cand_add;
          if (gc == 0) begin : g_stored
            assign cand_base = read0_expect[gi*HFH_SEQ_W+:HFH_SEQ_W];
            assign cand_add  = {HFH_CNT_W{1'b0}};
          end else if (gc == 1) begin : g_restore
            assign cand_base = read0_restore[gi*HFH_SEQ_W+:HFH_SEQ_W];
            assign cand_add  = {HFH_CNT_W{1'b0}};
          end else if (gc < 6) begin : g_stage1
            assign cand_base = h1_end[(gc-2)*HFH_SEQ_W+:HFH_SEQ_W];
            assign cand_add  = {HFH_CNT_W{1'b0}};
          end else begin : g_earlier
            assign cand_base = h0_seq[(gc-6)*HFH_SEQ_W+:HFH_SEQ_W];
            assign cand_add  = h0_count[(gc-6)*HFH_CNT_W+:HFH_CNT_W];
          end
          hfh_arb_cmp u_cmp (
              .cand_base(cand_base),
              .cand_add (cand_add),
              .hdr_seq  (h0_seq[gi*HFH_SEQ_W+:HFH_SEQ_W]),
              .hdr_count(h0_count[gi*HFH_CNT_W+:HFH_CNT_W]),
              .top_byte (h0_top[gi*3+:3]),
              .ge_seq   (cmp_ge_seq[gi*CANDS+gc]),
              .ge_end   (cmp_ge_end[gi*CANDS+gc]),
              .offset   (cmp_offset[(gi*CANDS+gc)*HFH_SKIP_W+:HFH_SKIP_W])
          );
        end else begin : g_unused
          assign cmp_ge_seq[gi*CANDS+gc] = 1'b0;
          assign cmp_ge_end[gi*CANDS+gc] = 1'b0;
          assign cmp_offset[(gi*CANDS+gc)*HFH_SKIP_W+:HFH_SKIP_W] = {HFH_SKIP_W{1'b0}};
        end
      end
    end
  endgenerate

  // FORWARDING INTO STAGE 1
  // E and the restore value of each stage 0 header's channel are picked after this
  // cycle's stage 1 writes, so stage 1 never reads a stale E. Decide source codes equal
  // the candidate numbers 0 to 5.
  reg [L*SRC_W-1:0] sel_expect;
  reg [L*SRC_W-1:0] sel_restore;
  reg [SRC_W-1:0] sel;
  reg [L-1:0] fwd_ge_seq;
  reg [L-1:0] fwd_ge_end;
  reg [L*HFH_SKIP_W-1:0] fwd_offset;
  reg [L*HFH_SEQ_W-1:0] fwd_expect;
  reg [L-1:0] restore_ge_seq;
  reg [L-1:0] restore_ge_end;
  reg [L*HFH_SKIP_W-1:0] restore_offset;
  reg [L*HFH_SEQ_W-1:0] restore_expect;

  always @* begin : b_forward
    integer i;
    integer k;
    integer l;
    integer c;

    sel_expect = {(L * SRC_W) {1'b0}};
    sel_restore = {(L * SRC_W) {1'b0}};
    sel = {SRC_W{1'b0}};
    fwd_ge_seq = {L{1'b0}};
    fwd_ge_end = {L{1'b0}};
    fwd_offset = {(L * HFH_SKIP_W) {1'b0}};
    fwd_expect = {(L * HFH_SEQ_W) {1'b0}};
    restore_ge_seq = {L{1'b0}};
    restore_ge_end = {L{1'b0}};
    restore_offset = {(L * HFH_SKIP_W) {1'b0}};
    restore_expect = {(L * HFH_SEQ_W) {1'b0}};
    for (i = 0; i < L; i = i + 1) begin
      sel = 3'd0;
      for (l = 0; l < L; l = l + 1) begin
        if (fc_hit[l] && f1_bad[l] && !rec_first[l] &&
            rec_channel[l*HFH_CH_W+:HFH_CH_W] == h0_channel[i*HFH_CH_W+:HFH_CH_W]) begin
          sel = 3'd1;
        end
      end
      for (k = 0; k < L; k = k + 1) begin
        if (dec_commit[k] &&
            h1_channel[k*HFH_CH_W+:HFH_CH_W] == h0_channel[i*HFH_CH_W+:HFH_CH_W]) begin
          sel = 3'd2 + k[SRC_W-1:0];
        end
      end
      sel_expect[i*SRC_W+:SRC_W] = sel;

      sel = 3'd1;
      for (k = 0; k < L; k = k + 1) begin
        if (dec_set_record[k] &&
            h1_channel[k*HFH_CH_W+:HFH_CH_W] == h0_channel[i*HFH_CH_W+:HFH_CH_W]) begin
          sel = dec_source[k*SRC_W+:SRC_W];
        end
      end
      sel_restore[i*SRC_W+:SRC_W] = sel;

      for (c = 0; c < 6; c = c + 1) begin
        if (sel_expect[i*SRC_W+:SRC_W] == c[SRC_W-1:0]) begin
          fwd_ge_seq[i] = cmp_ge_seq[i*CANDS+c];
          fwd_ge_end[i] = cmp_ge_end[i*CANDS+c];
          fwd_offset[i*HFH_SKIP_W+:HFH_SKIP_W] = cmp_offset[(i*CANDS+c)*HFH_SKIP_W+:HFH_SKIP_W];
        end
        if (sel_restore[i*SRC_W+:SRC_W] == c[SRC_W-1:0]) begin
          restore_ge_seq[i] = cmp_ge_seq[i*CANDS+c];
          restore_ge_end[i] = cmp_ge_end[i*CANDS+c];
          restore_offset[i*HFH_SKIP_W+:HFH_SKIP_W] = cmp_offset[(i*CANDS+c)*HFH_SKIP_W+:HFH_SKIP_W];
        end
      end
      case (sel_expect[i*SRC_W+:SRC_W])
        3'd0: fwd_expect[i*HFH_SEQ_W+:HFH_SEQ_W] = read0_expect[i*HFH_SEQ_W+:HFH_SEQ_W];
        3'd1: fwd_expect[i*HFH_SEQ_W+:HFH_SEQ_W] = read0_restore[i*HFH_SEQ_W+:HFH_SEQ_W];
        3'd2: fwd_expect[i*HFH_SEQ_W+:HFH_SEQ_W] = h1_end[0*HFH_SEQ_W+:HFH_SEQ_W];
        3'd3: fwd_expect[i*HFH_SEQ_W+:HFH_SEQ_W] = h1_end[1*HFH_SEQ_W+:HFH_SEQ_W];
        3'd4: fwd_expect[i*HFH_SEQ_W+:HFH_SEQ_W] = h1_end[2*HFH_SEQ_W+:HFH_SEQ_W];
        default: fwd_expect[i*HFH_SEQ_W+:HFH_SEQ_W] = h1_end[3*HFH_SEQ_W+:HFH_SEQ_W];
      endcase
      case (sel_restore[i*SRC_W+:SRC_W])
        3'd0: restore_expect[i*HFH_SEQ_W+:HFH_SEQ_W] = read0_expect[i*HFH_SEQ_W+:HFH_SEQ_W];
        3'd1: restore_expect[i*HFH_SEQ_W+:HFH_SEQ_W] = read0_restore[i*HFH_SEQ_W+:HFH_SEQ_W];
        3'd2: restore_expect[i*HFH_SEQ_W+:HFH_SEQ_W] = h1_end[0*HFH_SEQ_W+:HFH_SEQ_W];
        3'd3: restore_expect[i*HFH_SEQ_W+:HFH_SEQ_W] = h1_end[1*HFH_SEQ_W+:HFH_SEQ_W];
        3'd4: restore_expect[i*HFH_SEQ_W+:HFH_SEQ_W] = h1_end[2*HFH_SEQ_W+:HFH_SEQ_W];
        default: restore_expect[i*HFH_SEQ_W+:HFH_SEQ_W] = h1_end[3*HFH_SEQ_W+:HFH_SEQ_W];
      endcase
    end
  end

  // STAGE 0 TO 1
  reg [L*PAIRS-1:0] pair_ge_seq;
  reg [L*PAIRS-1:0] pair_ge_end;
  reg [L*PAIRS*HFH_SKIP_W-1:0] pair_offset;

  always @* begin : b_pairs
    integer i;
    integer k;

    pair_ge_seq = {(L * PAIRS) {1'b0}};
    pair_ge_end = {(L * PAIRS) {1'b0}};
    pair_offset = {(L * PAIRS * HFH_SKIP_W) {1'b0}};
    for (i = 0; i < L; i = i + 1) begin
      for (k = 0; k < PAIRS; k = k + 1) begin
        pair_ge_seq[i*PAIRS+k] = cmp_ge_seq[i*CANDS+6+k];
        pair_ge_end[i*PAIRS+k] = cmp_ge_end[i*CANDS+6+k];
        pair_offset[(i*PAIRS+k)*HFH_SKIP_W+:HFH_SKIP_W] =
            cmp_offset[(i*CANDS+6+k)*HFH_SKIP_W+:HFH_SKIP_W];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      h1_valid <= {L{1'b0}};
      h1_live  <= {L{1'b0}};
      h1_own   <= {L{1'b0}};
      f1_valid <= {L{1'b0}};
    end else if (clear) begin
      h1_valid <= {L{1'b0}};
      h1_live  <= {L{1'b0}};
      h1_own   <= {L{1'b0}};
      f1_valid <= {L{1'b0}};
    end else begin
      h1_valid <= rx_hdr_valid;
      h1_live  <= rx_hdr_valid & {L{~quiesce}};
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
      h1_kind <= rx_hdr_kind;
      h1_channel <= rx_hdr_channel;
      h1_session <= rx_hdr_session;
      h1_seq <= h0_seq;
      h1_count <= rx_hdr_count;
      h1_end <= h0_end;
      h1_plen <= rx_hdr_plen;
      h1_poff <= rx_hdr_poff;
      h1_time <= rx_hdr_time;
      h1_tag <= rx_hdr_tag;
      h1_own_bad <= rx_fc_bad;
      h1_top <= h0_top;
      h1_moff <= h0_moff;
      h1_lenfmt <= h0_lenfmt;
      h1_same_session <= h0_same_session;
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
      .read0_channel     (h0_channel),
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
      .stat_state        (stat_state)
  );

  // STAGE 2: DECISIONS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_dec_valid <= {L{1'b0}};
    end else if (clear) begin
      arb_dec_valid <= {L{1'b0}};
    end else begin
      arb_dec_valid <= h1_valid;
    end
  end

  reg [L*HFH_ACT_W-1:0] dec_action;
  reg [L*4-1:0] dec_seqw;

  always @* begin : b_dec_fields
    integer i;

    for (i = 0; i < L; i = i + 1) begin
      dec_action[i*HFH_ACT_W+:HFH_ACT_W] = dec_direct[i] ? HFH_ACT_DIRECT : HFH_ACT_DISCARD;
      dec_seqw[i*4+:4] = {1'b0, h1_top[i*3+:3]} + 4'd1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_dec_action <= {(L * HFH_ACT_W) {1'b0}};
      arb_dec_channel <= {(L * HFH_CH_W) {1'b0}};
      arb_dec_seq <= {(L * HFH_SEQ_W) {1'b0}};
      arb_dec_skip <= {(L * HFH_SKIP_W) {1'b0}};
      arb_dec_count <= {(L * HFH_CNT_W) {1'b0}};
      arb_dec_plen <= {(L * HFH_PLEN_W) {1'b0}};
      arb_dec_poff <= {(L * HFH_POFF_W) {1'b0}};
      arb_dec_moff <= {(L * HFH_MOFF_W) {1'b0}};
      arb_dec_lenfmt <= {(L * 4) {1'b0}};
      arb_dec_seqw <= {(L * 4) {1'b0}};
      arb_dec_time <= {(L * HFH_TS_W) {1'b0}};
      arb_dec_flags <= {(L * 3) {1'b0}};
    end else begin
      arb_dec_action <= dec_action;
      arb_dec_channel <= h1_channel;
      arb_dec_seq <= dec_out_seq;
      arb_dec_skip <= dec_out_skip;
      arb_dec_count <= h1_count;
      arb_dec_plen <= h1_plen;
      arb_dec_poff <= h1_poff;
      arb_dec_moff <= h1_moff;
      arb_dec_lenfmt <= h1_lenfmt;
      arb_dec_seqw <= dec_seqw;
      arb_dec_time <= h1_time;
      arb_dec_flags <= dec_out_flags;
    end
  end

  // STAGE 2: CHECK RESULTS
  // A check that arrives with its own header is sent one cycle after the decision, so the
  // lane always has the decision first.
  reg [L-1:0] own_valid_q;
  reg [L-1:0] own_bad_q;
  reg [L*HFH_CH_W-1:0] own_channel_q;
  reg [L*HFH_SEQ_W-1:0] own_first_q;
  reg [L*HFH_SEQ_W-1:0] own_end_q;
  reg [L*HFH_TS_W-1:0] own_time_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_valid_q   <= {L{1'b0}};
      arb_chk_valid <= {L{1'b0}};
    end else if (clear) begin
      own_valid_q   <= {L{1'b0}};
      arb_chk_valid <= {L{1'b0}};
    end else begin
      own_valid_q   <= dec_direct & h1_own;
      arb_chk_valid <= (fc_hit & rec_deliver) | own_valid_q;
    end
  end

  reg [L-1:0] chk_bad;
  reg [L*HFH_CH_W-1:0] chk_channel;
  reg [L*HFH_SEQ_W-1:0] chk_first;
  reg [L*HFH_SEQ_W-1:0] chk_end;
  reg [L*HFH_TS_W-1:0] chk_time;

  always @* begin : b_chk_fields
    integer l;

    for (l = 0; l < L; l = l + 1) begin
      if (fc_hit[l]) begin
        chk_bad[l] = f1_bad[l];
        chk_channel[l*HFH_CH_W+:HFH_CH_W] = rec_channel[l*HFH_CH_W+:HFH_CH_W];
        chk_first[l*HFH_SEQ_W+:HFH_SEQ_W] = rec_cancel_first[l*HFH_SEQ_W+:HFH_SEQ_W];
        chk_end[l*HFH_SEQ_W+:HFH_SEQ_W] = rec_end[l*HFH_SEQ_W+:HFH_SEQ_W];
        chk_time[l*HFH_TS_W+:HFH_TS_W] = rec_time[l*HFH_TS_W+:HFH_TS_W];
      end else begin
        chk_bad[l] = own_bad_q[l];
        chk_channel[l*HFH_CH_W+:HFH_CH_W] = own_channel_q[l*HFH_CH_W+:HFH_CH_W];
        chk_first[l*HFH_SEQ_W+:HFH_SEQ_W] = own_first_q[l*HFH_SEQ_W+:HFH_SEQ_W];
        chk_end[l*HFH_SEQ_W+:HFH_SEQ_W] = own_end_q[l*HFH_SEQ_W+:HFH_SEQ_W];
        chk_time[l*HFH_TS_W+:HFH_TS_W] = own_time_q[l*HFH_TS_W+:HFH_TS_W];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_bad_q <= {L{1'b0}};
      own_channel_q <= {(L * HFH_CH_W) {1'b0}};
      own_first_q <= {(L * HFH_SEQ_W) {1'b0}};
      own_end_q <= {(L * HFH_SEQ_W) {1'b0}};
      own_time_q <= {(L * HFH_TS_W) {1'b0}};
      arb_chk_bad <= {L{1'b0}};
      arb_chk_channel <= {(L * HFH_CH_W) {1'b0}};
      arb_chk_first <= {(L * HFH_SEQ_W) {1'b0}};
      arb_chk_end <= {(L * HFH_SEQ_W) {1'b0}};
      arb_chk_time <= {(L * HFH_TS_W) {1'b0}};
    end else begin
      own_bad_q <= h1_own_bad;
      own_channel_q <= h1_channel;
      own_first_q <= dec_cancel_first;
      own_end_q <= h1_end;
      own_time_q <= h1_time;
      arb_chk_bad <= chk_bad;
      arb_chk_channel <= chk_channel;
      arb_chk_first <= chk_first;
      arb_chk_end <= chk_end;
      arb_chk_time <= chk_time;
    end
  end

  // STAGE 2: COUNTER EVENTS
  reg [HFH_AM_EV_N*HFH_EV_CNT_W-1:0] event_d;

  function [HFH_EV_CNT_W-1:0] ones;
    input [L-1:0] bits;
    integer b;
    begin
      ones = {HFH_EV_CNT_W{1'b0}};
      for (b = 0; b < L; b = b + 1) begin
        ones = ones + {{(HFH_EV_CNT_W - 1) {1'b0}}, bits[b]};
      end
    end
  endfunction

  always @* begin
    event_d = {(HFH_AM_EV_N * HFH_EV_CNT_W) {1'b0}};
    event_d[HFH_AM_EV_DIRECT*HFH_EV_CNT_W+:HFH_EV_CNT_W] = ones(dec_direct);
    event_d[HFH_AM_EV_DUPLICATE*HFH_EV_CNT_W+:HFH_EV_CNT_W] = ones(dec_duplicate);
    event_d[HFH_AM_EV_OLD_SESSION*HFH_EV_CNT_W+:HFH_EV_CNT_W] = ones(dec_old_session);
    event_d[HFH_AM_EV_SESSION*HFH_EV_CNT_W+:HFH_EV_CNT_W] = ones(dec_switch);
    event_d[HFH_AM_EV_HOLD_DROP*HFH_EV_CNT_W+:HFH_EV_CNT_W] = ones(dec_hold_drop);
    event_d[HFH_AM_EV_HEARTBEAT*HFH_EV_CNT_W+:HFH_EV_CNT_W] = ones(dec_heartbeat);
    event_d[HFH_AM_EV_EOS*HFH_EV_CNT_W+:HFH_EV_CNT_W] = ones(dec_eos);
    event_d[HFH_AM_EV_CHAN_RESET_DROP*HFH_EV_CNT_W+:HFH_EV_CNT_W] = ones(dec_reset_drop);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_event <= {(HFH_AM_EV_N * HFH_EV_CNT_W) {1'b0}};
    end else if (clear) begin
      arb_event <= {(HFH_AM_EV_N * HFH_EV_CNT_W) {1'b0}};
    end else begin
      arb_event <= event_d;
    end
  end

endmodule
