// Serial-number compare of one candidate expected sequence with a header's range.

module hfh_arb_cmp (
    cand_base,
    cand_add,
    hdr_seq,
    hdr_count,
    top_byte,
    ge_seq,
    ge_end,
    offset
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hfh_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire [HFH_SEQ_W-1:0] cand_base;  // candidate E, or s of an earlier header
  input wire [HFH_CNT_W-1:0] cand_add;  // zero, or c of that earlier header
  input wire [HFH_SEQ_W-1:0] hdr_seq;
  input wire [HFH_CNT_W-1:0] hdr_count;
  input wire [2:0] top_byte;  // sequence width in bytes minus one
  output wire ge_seq;  // candidate at or after s
  output wire ge_end;  // candidate at or after s + c
  output wire [HFH_SKIP_W-1:0] offset;  // candidate - s, within the width

  wire [HFH_SEQ_W-1:0] diff_seq;
  wire [HFH_SEQ_W-1:0] diff_end;

  // Both differences are single carry-save sums, so no adder feeds another adder here.
  assign diff_seq = cand_base + {{(HFH_SEQ_W - HFH_CNT_W) {1'b0}}, cand_add} - hdr_seq;
  assign diff_end = cand_base + {{(HFH_SEQ_W - HFH_CNT_W) {1'b0}}, cand_add} - hdr_seq -
      {{(HFH_SEQ_W - HFH_CNT_W) {1'b0}}, hdr_count};

  // SIGN AT THE WIDTH
  assign ge_seq = ~diff_seq[{top_byte, 3'b111}];
  assign ge_end = ~diff_end[{top_byte, 3'b111}];
  assign offset = (top_byte == 3'd0) ? {8'd0, diff_seq[7:0]} : diff_seq[HFH_SKIP_W-1:0];

endmodule
