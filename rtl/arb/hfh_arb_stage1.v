// Stage 1 of the arbiter: slot 0 sharing, stage 1 registers and the signals around the decisions.

module hfh_arb_stage1 (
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
    rx_fc_valid,
    rx_fc_bad,
    rx_fc_tag,
    fix_hdr_valid,
    fix_hdr_ready,
    fix_hdr_kind,
    fix_hdr_channel,
    fix_hdr_session,
    fix_hdr_seq,
    fix_hdr_count,
    fix_hdr_plen,
    fix_hdr_time,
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
    hold_hdl_valid,
    hold_hdl_handle,
    fix_dec_valid,
    fix_dec_action,
    in_valid,
    in_kind,
    in_channel,
    in_session,
    in_seq,
    in_count,
    in_fc_valid,
    h0_top,
    h0_moff,
    h0_lenfmt,
    h0_seq,
    h0_end,
    h0_own,
    h0_same_session,
    h0_unmatched,
    pair_ge_seq,
    pair_ge_end,
    pair_offset,
    h1_valid,
    h1_live,
    h1_fix,
    h1_cand,
    h1_cand_release,
    h1_cand_good,
    h1_cand_empty,
    h1_cand_start,
    h1_cand_recovered,
    h1_cand_handle,
    h1_cand_index,
    h1_kind,
    h1_channel,
    h1_session,
    h1_seq,
    h1_count,
    h1_end,
    h1_plen,
    h1_poff,
    h1_time,
    h1_tag,
    h1_own,
    h1_own_bad,
    h1_top,
    h1_moff,
    h1_lenfmt,
    h1_same_session,
    h1_unmatched,
    h1_pair_ge_seq,
    h1_pair_ge_end,
    h1_pair_offset,
    f1_valid,
    f1_bad,
    f1_tag,
    rec_valid,
    rec_tag,
    fc_hit,
    dec_direct,
    dec_set_record,
    dec_cand_record,
    cand_line,
    cand_tag,
    h1_epoch,
    cand_record_line,
    record_handle,
    push_valid,
    push_seq,
    push_top,
    push_record,
    push_line,
    push_tag,
    push_cancel,
    push_epoch,
    push_channel,
    fc_bad_hit
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hfh_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam L = HFH_LINES;
  localparam PAIRS = HFH_LINES - 1;
  localparam H_W = HFH_HANDLE_W;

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
  input wire [L-1:0] rx_fc_valid;
  input wire [L-1:0] rx_fc_bad;
  input wire [L*HFH_TAG_W-1:0] rx_fc_tag;

  // REBUILT HEADERS AND HOLD CANDIDATES
  input wire fix_hdr_valid;
  output wire fix_hdr_ready;
  input wire [HFH_KIND_W-1:0] fix_hdr_kind;
  input wire [HFH_CH_W-1:0] fix_hdr_channel;
  input wire [HFH_SESS_W-1:0] fix_hdr_session;
  input wire [HFH_SEQ_W-1:0] fix_hdr_seq;
  input wire [HFH_CNT_W-1:0] fix_hdr_count;
  input wire [HFH_PLEN_W-1:0] fix_hdr_plen;
  input wire [HFH_TS_W-1:0] fix_hdr_time;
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
  input wire [HFH_SOURCES-1:0] hold_hdl_valid;
  input wire [L*H_W-1:0] hold_hdl_handle;  // ready handles of the lines

  // STAGE 2 DECISIONS
  input wire fix_dec_valid;
  input wire [HFH_ACT_W-1:0] fix_dec_action;

  // STAGE 0
  output wire [L-1:0] in_valid;
  output wire [L*HFH_KIND_W-1:0] in_kind;
  output wire [L*HFH_CH_W-1:0] in_channel;
  output wire [L*HFH_SESS_W-1:0] in_session;
  output wire [L*HFH_SEQ_W-1:0] in_seq;
  output wire [L*HFH_CNT_W-1:0] in_count;
  output wire [L-1:0] in_fc_valid;
  input wire [L*3-1:0] h0_top;
  input wire [L*HFH_MOFF_W-1:0] h0_moff;
  input wire [L*4-1:0] h0_lenfmt;
  input wire [L*HFH_SEQ_W-1:0] h0_seq;
  input wire [L*HFH_SEQ_W-1:0] h0_end;
  input wire [L-1:0] h0_own;
  input wire [L*PAIRS-1:0] h0_same_session;
  input wire [L-1:0] h0_unmatched;
  input wire [L*PAIRS-1:0] pair_ge_seq;
  input wire [L*PAIRS-1:0] pair_ge_end;
  input wire [L*PAIRS*HFH_SKIP_W-1:0] pair_offset;

  // STAGE 1
  output reg [L-1:0] h1_valid;
  output reg [L-1:0] h1_live;
  output reg h1_fix;  // slot 0 holds a rebuilt packet
  output reg h1_cand;  // slot 0 holds a hold candidate
  output reg h1_cand_release;
  output reg h1_cand_good;
  output reg h1_cand_empty;  // offered packet without messages, a held heartbeat
  output reg h1_cand_start;
  output reg h1_cand_recovered;
  output reg [H_W-1:0] h1_cand_handle;
  output reg [HFH_CNT_W-1:0] h1_cand_index;
  output reg [L*HFH_KIND_W-1:0] h1_kind;
  output reg [L*HFH_CH_W-1:0] h1_channel;
  output reg [L*HFH_SESS_W-1:0] h1_session;
  output reg [L*HFH_SEQ_W-1:0] h1_seq;
  output reg [L*HFH_CNT_W-1:0] h1_count;
  output reg [L*HFH_SEQ_W-1:0] h1_end;
  output reg [L*HFH_PLEN_W-1:0] h1_plen;
  output reg [L*HFH_POFF_W-1:0] h1_poff;
  output reg [L*HFH_TS_W-1:0] h1_time;
  output reg [L*HFH_TAG_W-1:0] h1_tag;
  output reg [L-1:0] h1_own;
  output reg [L-1:0] h1_own_bad;
  output reg [L*3-1:0] h1_top;
  output reg [L*HFH_MOFF_W-1:0] h1_moff;
  output reg [L*4-1:0] h1_lenfmt;
  output reg [L*PAIRS-1:0] h1_same_session;
  output reg [L-1:0] h1_unmatched;
  output reg [L*PAIRS-1:0] h1_pair_ge_seq;
  output reg [L*PAIRS-1:0] h1_pair_ge_end;
  output reg [L*PAIRS*HFH_SKIP_W-1:0] h1_pair_offset;
  output reg [L-1:0] f1_valid;  // frame checks other than a header's own
  output reg [L-1:0] f1_bad;
  output reg [L*HFH_TAG_W-1:0] f1_tag;

  // RECORDS AND DECISIONS OF STAGE 1
  input wire [L-1:0] rec_valid;
  input wire [L*HFH_TAG_W-1:0] rec_tag;
  output reg [L-1:0] fc_hit;
  input wire [L-1:0] dec_direct;
  input wire [L-1:0] dec_set_record;
  input wire dec_cand_record;
  input wire [HFH_LINE_W-1:0] cand_line;
  input wire [HFH_TAG_W-1:0] cand_tag;
  input wire [L-1:0] h1_epoch;
  output reg [L-1:0] cand_record_line;
  output reg [L*H_W-1:0] record_handle;

  // ADMISSION QUEUE PUSHES
  output reg [HFH_LANES-1:0] push_valid;
  output reg [HFH_LANES*HFH_SEQ_W-1:0] push_seq;
  output reg [HFH_LANES*3-1:0] push_top;
  output reg [HFH_LANES-1:0] push_record;
  output reg [HFH_LANES*HFH_LINE_W-1:0] push_line;
  output reg [HFH_LANES*HFH_TAG_W-1:0] push_tag;
  output reg [HFH_LANES-1:0] push_cancel;
  output reg [HFH_LANES-1:0] push_epoch;
  output reg [HFH_LANES*HFH_CH_W-1:0] push_channel;
  output reg [L-1:0] fc_bad_hit;

  // SLOT 0 SHARING
  // A rebuilt packet's header and a hold candidate take slot 0 in a cycle with no line
  // header, so they go through the same compares and forwarding as a line header. When both
  // wait, the rebuilt header goes first and the candidate goes first in the next free cycle.
  // Both are refused while the synchronized reset is low, because a header taken then is
  // never decided. A rebuilt header also waits for its source's ready handle, and for the
  // decision before it to be taken, so it is never dropped for want of a handle.
  reg cand_turn_q;
  wire fix_kept_out = fix_dec_valid && fix_dec_action != HFH_ACT_DISCARD;
  wire fix_want = fix_hdr_valid && hold_hdl_valid[HFH_SRC_FIX] && !h1_fix && !fix_kept_out;
  wire slot_free = rst_n && !(|rx_hdr_valid) && !quiesce && !clear;
  wire cand_pref = hold_cand_valid && (cand_turn_q || !fix_want);
  wire cand_take = slot_free && cand_pref;
  wire fix_take = slot_free && fix_want && !cand_pref;
  wire [L-1:0] alt_slot = {{(L - 1) {1'b0}}, fix_take || cand_take};
  assign in_valid = rx_hdr_valid | alt_slot;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_turn_q <= 1'b0;
    end else if (clear) begin
      cand_turn_q <= 1'b0;
    end else if (cand_take) begin
      cand_turn_q <= 1'b0;
    end else if (fix_take && hold_cand_valid) begin
      cand_turn_q <= 1'b1;
    end
  end

  reg [HFH_KIND_W-1:0] alt_kind;
  reg [  HFH_CH_W-1:0] alt_channel;
  reg [ HFH_SEQ_W-1:0] alt_seq;
  reg [ HFH_CNT_W-1:0] alt_count;

  always @* begin
    if (cand_pref) begin
      alt_kind = HFH_KIND_DATA;
      alt_channel = hold_cand_channel;
      alt_seq = hold_cand_seq;
      alt_count = hold_cand_count;
    end else begin
      alt_kind = fix_hdr_kind;
      alt_channel = fix_hdr_channel;
      alt_seq = fix_hdr_seq;
      alt_count = fix_hdr_count;
    end
  end

  wire alt_take = fix_take || cand_take;
  assign in_kind = alt_take ? {rx_hdr_kind[L*HFH_KIND_W-1:HFH_KIND_W], alt_kind} : rx_hdr_kind;
  assign in_channel = alt_take ?
      {rx_hdr_channel[L*HFH_CH_W-1:HFH_CH_W], alt_channel} : rx_hdr_channel;
  assign in_session = fix_take ?
      {rx_hdr_session[L*HFH_SESS_W-1:HFH_SESS_W], fix_hdr_session} : rx_hdr_session;
  assign in_seq = alt_take ? {rx_hdr_seq[L*HFH_SEQ_W-1:HFH_SEQ_W], alt_seq} : rx_hdr_seq;
  assign in_count = alt_take ? {rx_hdr_count[L*HFH_CNT_W-1:HFH_CNT_W], alt_count} : rx_hdr_count;
  wire [L*HFH_PLEN_W-1:0] in_plen = fix_take ?
      {rx_hdr_plen[L*HFH_PLEN_W-1:HFH_PLEN_W], fix_hdr_plen} : rx_hdr_plen;
  wire [L*HFH_POFF_W-1:0] in_poff = fix_take ?
      {rx_hdr_poff[L*HFH_POFF_W-1:HFH_POFF_W], {HFH_POFF_W{1'b0}}} : rx_hdr_poff;
  wire [L*HFH_TS_W-1:0] in_time = fix_take ?
      {rx_hdr_time[L*HFH_TS_W-1:HFH_TS_W], fix_hdr_time} : rx_hdr_time;
  assign in_fc_valid = rx_fc_valid & ~alt_slot;  // slot 0 has no own check then

  assign fix_hdr_ready = fix_take;
  assign hold_cand_ready = cand_take;

  // STAGE 1 REGISTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      h1_valid <= {L{1'b0}};
      h1_live  <= {L{1'b0}};
      h1_fix   <= 1'b0;
      h1_cand  <= 1'b0;
      h1_own   <= {L{1'b0}};
      f1_valid <= {L{1'b0}};
    end else if (clear) begin
      h1_valid <= {L{1'b0}};
      h1_live  <= {L{1'b0}};
      h1_fix   <= 1'b0;
      h1_cand  <= 1'b0;
      h1_own   <= {L{1'b0}};
      f1_valid <= {L{1'b0}};
    end else begin
      h1_valid <= rx_hdr_valid;
      h1_live  <= in_valid & {L{~quiesce}};
      h1_fix   <= fix_take;
      h1_cand  <= cand_take;
      h1_own   <= h0_own;
      f1_valid <= rx_fc_valid & ~h0_own;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      h1_cand_release <= 1'b0;
      h1_cand_good <= 1'b0;
      h1_cand_empty <= 1'b0;
      h1_cand_start <= 1'b0;
      h1_cand_recovered <= 1'b0;
      h1_cand_handle <= {H_W{1'b0}};
      h1_cand_index <= {HFH_CNT_W{1'b0}};
    end else begin
      h1_cand_release <= hold_cand_release;
      h1_cand_good <= hold_cand_good;
      h1_cand_empty <= hold_cand_count == {HFH_CNT_W{1'b0}};
      h1_cand_start <= hold_cand_start;
      h1_cand_recovered <= hold_cand_recovered;
      h1_cand_handle <= hold_cand_handle;
      h1_cand_index <= hold_cand_index;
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

  // RECORD HANDLES AND HELD CHANNELS
  always @* begin : b_cand_record
    integer l;

    for (l = 0; l < L; l = l + 1) begin
      cand_record_line[l] = dec_cand_record && cand_line == l[HFH_LINE_W-1:0];
    end
    record_handle = hold_hdl_handle;
    if (h1_cand) begin
      record_handle[H_W-1:0] = h1_cand_handle;
    end
  end

  // ADMISSION REPORTS
  // Every direct packet is queued on its lane with its s, so a diversion can move E back to
  // s + index.

  always @* begin : b_push
    integer l;
    integer m;

    push_valid = {HFH_LANES{1'b0}};
    push_seq = {(HFH_LANES * HFH_SEQ_W) {1'b0}};
    push_top = {(HFH_LANES * 3) {1'b0}};
    push_record = {HFH_LANES{1'b0}};
    push_line = {(HFH_LANES * HFH_LINE_W) {1'b0}};
    push_tag = {(HFH_LANES * HFH_TAG_W) {1'b0}};
    push_cancel = {HFH_LANES{1'b0}};
    push_epoch = {HFH_LANES{h1_epoch[0]}};
    push_channel = {HFH_LANES{h1_channel[0+:HFH_CH_W]}};
    for (l = 0; l < L; l = l + 1) begin
      push_valid[l] = dec_direct[l] && !(l == 0 && (h1_fix || h1_cand));
      push_seq[l*HFH_SEQ_W+:HFH_SEQ_W] = h1_seq[l*HFH_SEQ_W+:HFH_SEQ_W];
      push_top[l*3+:3] = h1_top[l*3+:3];
      push_record[l] = dec_set_record[l];
      push_line[l*HFH_LINE_W+:HFH_LINE_W] = l[HFH_LINE_W-1:0];
      push_tag[l*HFH_TAG_W+:HFH_TAG_W] = h1_tag[l*HFH_TAG_W+:HFH_TAG_W];
      push_cancel[l] = h1_own[l] && h1_own_bad[l];
      push_epoch[l] = h1_epoch[l];
      push_channel[l*HFH_CH_W+:HFH_CH_W] = h1_channel[l*HFH_CH_W+:HFH_CH_W];
    end
    for (m = L; m < HFH_LANES; m = m + 1) begin
      push_seq[m*HFH_SEQ_W+:HFH_SEQ_W] = h1_seq[0+:HFH_SEQ_W];
      push_top[m*3+:3] = h1_top[0+:3];
    end
    push_valid[HFH_LANE_FIX] = dec_direct[0] && h1_fix;
    push_valid[HFH_LANE_HOLD] = dec_direct[0] && h1_cand;
    // A hold lane packet is offered from message index, so its s is worked out here.
    push_seq[HFH_LANE_HOLD*HFH_SEQ_W+:HFH_SEQ_W] = h1_seq[0+:HFH_SEQ_W] -
        {{(HFH_SEQ_W - HFH_CNT_W) {1'b0}}, h1_cand_index};
    push_record[HFH_LANE_HOLD] = dec_cand_record;
    push_line[HFH_LANE_HOLD*HFH_LINE_W+:HFH_LINE_W] = cand_line;
    push_tag[HFH_LANE_HOLD*HFH_TAG_W+:HFH_TAG_W] = cand_tag;

    for (l = 0; l < L; l = l + 1) begin
      fc_bad_hit[l] = fc_hit[l] && f1_bad[l];
    end
  end

endmodule
