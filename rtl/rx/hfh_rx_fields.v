// Venue header fields at the offsets of one profile.

module hfh_rx_fields #(
    parameter BYTES = 64
) (
    fld_bytes,
    fld_prof,
    fld_session,
    fld_seq,
    fld_count
);

  `include "hfh_defs.vh"

  localparam POS_W = 9;
  localparam SESS_BYTES = HFH_SESS_W / 8;
  localparam SEQ_BYTES = HFH_SEQ_W / 8;
  localparam CNT_BYTES = HFH_CNT_W / 8;
  localparam [3:0] SEQ_WIDTH_MAX = SEQ_BYTES[3:0];

  input wire [BYTES*8-1:0] fld_bytes;  // venue payload bytes from 0, byte 0 in bits 7:0
  input wire [HFH_PROF_W-1:0] fld_prof;
  output wire [HFH_SESS_W-1:0] fld_session;
  output wire [HFH_SEQ_W-1:0] fld_seq;
  output wire [HFH_CNT_W-1:0] fld_count;

  // Bytes past the window read zero, which only a profile with a field beyond its
  // first-message offset can reach. Only the profile's bits above are used.
  function [7:0] pick;
    input [BYTES*8-1:0] bytes;
    input [POS_W-1:0] pos;
    begin
      if (pos < BYTES) pick = bytes[pos*8+:8];
      else pick = 8'd0;
    end
  endfunction

  // PROFILE
  wire [7:0] sess_off;
  wire [3:0] sess_width;
  wire [7:0] seq_off;
  wire [3:0] seq_width_raw;
  wire [3:0] seq_width;
  wire       seq_le;
  wire [7:0] cnt_off;
  wire [1:0] cnt_width;
  wire       cnt_le;

  assign sess_off      = fld_prof[HFH_PF_SESS_OFF+:8];
  assign sess_width    = fld_prof[HFH_PF_SESS_W+:4];
  assign seq_off       = fld_prof[HFH_PF_SEQ_OFF+:8];
  assign seq_width_raw = fld_prof[HFH_PF_SEQ_W+:4];
  assign seq_le        = fld_prof[HFH_PF_SEQ_LE];
  assign cnt_off       = fld_prof[HFH_PF_CNT_OFF+:8];
  assign cnt_width     = fld_prof[HFH_PF_CNT_W+:2];
  assign cnt_le        = fld_prof[HFH_PF_CNT_LE];

  // SESSION
  genvar i;
  generate
    for (i = 0; i < SESS_BYTES; i = i + 1) begin : g_sess
      wire [POS_W-1:0] pos = {1'b0, sess_off} + i;
      assign fld_session[i*8+:8] = (i < sess_width) ? pick(fld_bytes, pos) : 8'd0;
    end
  endgenerate

  // SEQUENCE
  // A width outside 1 to 8 is taken as 8, as in the arbiter's serial arithmetic.
  assign seq_width = ((seq_width_raw == 4'd0) || (seq_width_raw > SEQ_WIDTH_MAX)) ?
      SEQ_WIDTH_MAX : seq_width_raw;

  // Byte i of the value; a big-endian field holds it at offset width - 1 - i.
  generate
    for (i = 0; i < SEQ_BYTES; i = i + 1) begin : g_seq
      wire [POS_W-1:0] pos_le = {1'b0, seq_off} + i;
      wire [POS_W-1:0] pos_be = {1'b0, seq_off} + {5'd0, seq_width} - 1 - i;
      assign fld_seq[i*8+:8] = (i < seq_width) ? pick(fld_bytes, seq_le ? pos_le : pos_be) : 8'd0;
    end
  endgenerate

  // COUNT
  wire [HFH_CNT_W-1:0] cnt_raw;

  generate
    for (i = 0; i < CNT_BYTES; i = i + 1) begin : g_cnt
      wire [POS_W-1:0] pos_le = {1'b0, cnt_off} + i;
      wire [POS_W-1:0] pos_be = {1'b0, cnt_off} + {7'd0, cnt_width} - 1 - i;
      assign cnt_raw[i*8+:8] = (i < cnt_width) ? pick(fld_bytes, cnt_le ? pos_le : pos_be) : 8'd0;
    end
  endgenerate

  // Width 0 means one message per packet.
  assign fld_count = (cnt_width == 2'd0) ? 16'd1 : cnt_raw;

endmodule
