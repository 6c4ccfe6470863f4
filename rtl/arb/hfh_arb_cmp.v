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

  wire [HFH_SEQ_W-1:0] add_ext = {{(HFH_SEQ_W - HFH_CNT_W) {1'b0}}, cand_add};
  wire [HFH_SEQ_W-1:0] count_inv = ~{{(HFH_SEQ_W - HFH_CNT_W) {1'b0}}, hdr_count};
  wire [HFH_SEQ_W-1:0] seq_inv = ~hdr_seq;

  // CARRY-SAVE SUMS
  // The operands are reduced with explicit 3:2 compressors, so each difference is one
  // two-operand add. The subtractions' +1 terms go into the free low bit of each carry row.
  wire [HFH_SEQ_W-1:0] sum1 = cand_base ^ add_ext ^ seq_inv;
  wire [HFH_SEQ_W-2:0] carry1 = (cand_base[HFH_SEQ_W-2:0] & add_ext[HFH_SEQ_W-2:0]) |
      (cand_base[HFH_SEQ_W-2:0] & seq_inv[HFH_SEQ_W-2:0]) |
      (add_ext[HFH_SEQ_W-2:0] & seq_inv[HFH_SEQ_W-2:0]);
  wire [HFH_SEQ_W-1:0] row1 = {carry1, 1'b1};
  wire [HFH_SEQ_W-1:0] sum2 = sum1 ^ row1 ^ count_inv;
  wire [HFH_SEQ_W-2:0] carry2 = (sum1[HFH_SEQ_W-2:0] & row1[HFH_SEQ_W-2:0]) |
      (sum1[HFH_SEQ_W-2:0] & count_inv[HFH_SEQ_W-2:0]) |
      (row1[HFH_SEQ_W-2:0] & count_inv[HFH_SEQ_W-2:0]);
  wire [HFH_SEQ_W-1:0] row2 = {carry2, 1'b1};

  // PREFIX ADDERS
  // Kogge-Stone carries, because only the sign bits and the low 16 bits are used and a
  // ripple carry over 64 bits does not fit the stage.
  localparam LEVELS = 6;  // log2 of the sequence width

  wire [HFH_SEQ_W-1:0] diff_seq;
  wire [HFH_SEQ_W-1:0] diff_end;
  // The last level's propagate words and its top carries are not needed by the sums.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [(LEVELS+1)*HFH_SEQ_W-1:0] gen_seq;
  wire [(LEVELS+1)*HFH_SEQ_W-1:0] prop_seq;
  wire [(LEVELS+1)*HFH_SEQ_W-1:0] gen_end;
  wire [(LEVELS+1)*HFH_SEQ_W-1:0] prop_end;
  /* verilator lint_on UNUSEDSIGNAL */

  assign gen_seq[0+:HFH_SEQ_W]  = sum1 & row1;
  assign prop_seq[0+:HFH_SEQ_W] = sum1 ^ row1;
  assign gen_end[0+:HFH_SEQ_W]  = sum2 & row2;
  assign prop_end[0+:HFH_SEQ_W] = sum2 ^ row2;

  // Each level is written as whole words, so the simulator evaluates one expression per
  // level instead of one per bit. LOW keeps the bits below the span, which pass through.
  genvar level;
  generate
    for (level = 0; level < LEVELS; level = level + 1) begin : g_level
      localparam SPAN = 1 << level;
      localparam [HFH_SEQ_W-1:0] LOW = {{(HFH_SEQ_W - SPAN) {1'b0}}, {SPAN{1'b1}}};
      wire [HFH_SEQ_W-1:0] gen_seq_in = gen_seq[level*HFH_SEQ_W+:HFH_SEQ_W];
      wire [HFH_SEQ_W-1:0] prop_seq_in = prop_seq[level*HFH_SEQ_W+:HFH_SEQ_W];
      wire [HFH_SEQ_W-1:0] gen_end_in = gen_end[level*HFH_SEQ_W+:HFH_SEQ_W];
      wire [HFH_SEQ_W-1:0] prop_end_in = prop_end[level*HFH_SEQ_W+:HFH_SEQ_W];

      assign gen_seq[(level+1)*HFH_SEQ_W+:HFH_SEQ_W] = gen_seq_in |
          (prop_seq_in & (gen_seq_in << SPAN));
      assign prop_seq[(level+1)*HFH_SEQ_W+:HFH_SEQ_W] = prop_seq_in &
          ((prop_seq_in << SPAN) | LOW);
      assign gen_end[(level+1)*HFH_SEQ_W+:HFH_SEQ_W] = gen_end_in |
          (prop_end_in & (gen_end_in << SPAN));
      assign prop_end[(level+1)*HFH_SEQ_W+:HFH_SEQ_W] = prop_end_in &
          ((prop_end_in << SPAN) | LOW);
    end
  endgenerate

  // Bit i of a sum is its propagate bit XOR the generate of the bits below it.
  assign diff_seq = prop_seq[0+:HFH_SEQ_W] ^ {gen_seq[LEVELS*HFH_SEQ_W+:HFH_SEQ_W-1], 1'b0};
  assign diff_end = prop_end[0+:HFH_SEQ_W] ^ {gen_end[LEVELS*HFH_SEQ_W+:HFH_SEQ_W-1], 1'b0};

  // SIGN AT THE WIDTH
  assign ge_seq   = ~diff_seq[{top_byte, 3'b111}];
  assign ge_end   = ~diff_end[{top_byte, 3'b111}];
  assign offset   = (top_byte == 3'd0) ? {8'd0, diff_seq[7:0]} : diff_seq[HFH_SKIP_W-1:0];

endmodule
