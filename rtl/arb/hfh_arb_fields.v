// Stage 0 of the arbiter: profile lookup, sequence mask and end of each line header.

module hfh_arb_fields (
    rx_hdr_valid,
    rx_hdr_kind,
    rx_hdr_channel,
    rx_hdr_session,
    rx_hdr_seq,
    rx_hdr_count,
    rx_hdr_tag,
    rx_fc_valid,
    rx_fc_tag,
    chan_prof,
    prof,
    req_chan_open,
    rec_unsolicited,
    h0_top,
    h0_moff,
    h0_lenfmt,
    h0_seq,
    h0_count,
    h0_end,
    h0_own,
    h0_same_session,
    h0_unmatched
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hfh_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam L = HFH_LINES;
  localparam PAIRS = HFH_LINES - 1;

  input wire [L-1:0] rx_hdr_valid;
  input wire [L*HFH_KIND_W-1:0] rx_hdr_kind;
  input wire [L*HFH_CH_W-1:0] rx_hdr_channel;
  input wire [L*HFH_SESS_W-1:0] rx_hdr_session;
  input wire [L*HFH_SEQ_W-1:0] rx_hdr_seq;
  input wire [L*HFH_CNT_W-1:0] rx_hdr_count;
  input wire [L*HFH_TAG_W-1:0] rx_hdr_tag;
  input wire [L-1:0] rx_fc_valid;
  input wire [L*HFH_TAG_W-1:0] rx_fc_tag;
  input wire [HFH_CHANNELS*HFH_PROF_IDX_W-1:0] chan_prof;
  // Offsets of the venue fields and the end-of-session value are used by the receivers only.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [HFH_PROFILES*HFH_PROF_W-1:0] prof;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [HFH_CHANNELS-1:0] req_chan_open;
  input wire rec_unsolicited;
  output reg [L*3-1:0] h0_top;  // sequence width in bytes minus one
  output reg [L*HFH_MOFF_W-1:0] h0_moff;
  output reg [L*4-1:0] h0_lenfmt;
  output reg [L*HFH_SEQ_W-1:0] h0_seq;
  output reg [L*HFH_CNT_W-1:0] h0_count;  // zero for heartbeats and end of session
  output reg [L*HFH_SEQ_W-1:0] h0_end;
  output reg [L-1:0] h0_own;  // own frame check in the same cycle
  output reg [L*PAIRS-1:0] h0_same_session;  // [i*3+k] session of i equals that of k
  output reg [L-1:0] h0_unmatched;  // recovery-line data with no request open

  reg [HFH_PROF_IDX_W-1:0] prof_index;
  reg [HFH_PROF_W-1:0] prof_fields;
  reg [3:0] seq_bytes;
  reg [HFH_SEQ_W-1:0] seq_mask;
  reg [HFH_KIND_W-1:0] kind;
  reg channel_open;

  always @* begin : b_fields
    integer i;
    integer k;

    h0_top = {(L * 3) {1'b0}};
    h0_moff = {(L * HFH_MOFF_W) {1'b0}};
    h0_lenfmt = {(L * 4) {1'b0}};
    h0_seq = {(L * HFH_SEQ_W) {1'b0}};
    h0_count = {(L * HFH_CNT_W) {1'b0}};
    h0_end = {(L * HFH_SEQ_W) {1'b0}};
    h0_own = {L{1'b0}};
    h0_same_session = {(L * PAIRS) {1'b0}};
    h0_unmatched = {L{1'b0}};
    prof_index = {HFH_PROF_IDX_W{1'b0}};
    prof_fields = {HFH_PROF_W{1'b0}};
    seq_bytes = 4'd0;
    seq_mask = {HFH_SEQ_W{1'b0}};
    kind = {HFH_KIND_W{1'b0}};
    channel_open = 1'b0;
    for (i = 0; i < L; i = i + 1) begin
      // Indexed selects keep the channel-to-profile lookup a balanced multiplexer.
      prof_index = chan_prof[rx_hdr_channel[i*HFH_CH_W+:HFH_CH_W]*HFH_PROF_IDX_W+:HFH_PROF_IDX_W];
      channel_open = req_chan_open[rx_hdr_channel[i*HFH_CH_W+:HFH_CH_W]];
      prof_fields = prof[prof_index*HFH_PROF_W+:HFH_PROF_W];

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
      h0_unmatched[i] = i[HFH_LINE_W-1:0] == HFH_LINE_REC && kind == HFH_KIND_DATA && !channel_open &&
          !rec_unsolicited;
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

endmodule
