// Eight 16-term GF(2^8) dot products over one syndrome word, plus suspect and pair terms.

module hfh_fix_dot (
    clk,
    rst_n,
    clear,
    dot_in_valid,
    dot_in_slot,
    dot_in_pos,
    dot_in_word,
    dot_in_buf,
    dot_in_wgt,
    dot_in_sus_en,
    dot_in_sus_bytes,
    dot_in_pair_en,
    dot_in_pair_ok,
    dot_in_syn,
    dot_out_valid,
    dot_out_slot,
    dot_out_pos,
    dot_out_word,
    dot_out_buf,
    dot_out_data
);

  `include "hfh_defs.vh"
  `include "hfh_fec_defs.vh"

  localparam COLS = HFH_FEC_COLS_PER_WORD;
  localparam TERMS = HFH_SYN_PER_COL;
  localparam COL_SYN_W = TERMS * 8;

  input wire clk;
  input wire rst_n;
  input wire clear;

  input wire dot_in_valid;
  input wire [HFH_SLOT_W-1:0] dot_in_slot;
  input wire [HFH_FEC_POS_W-1:0] dot_in_pos;
  input wire [HFH_SYN_WORD_IDX_W-1:0] dot_in_word;
  input wire dot_in_buf;
  input wire [HFH_FEC_WGT_W-1:0] dot_in_wgt;  // w_i in [8i +: 8]
  input wire dot_in_sus_en;
  input wire [HFH_DATA_W-1:0] dot_in_sus_bytes;
  input wire dot_in_pair_en;
  input wire [TERMS-2:0] dot_in_pair_ok;  // byte i may start a pair
  input wire [HFH_SYN_WORD_W-1:0] dot_in_syn;

  output reg dot_out_valid;
  output reg [HFH_SLOT_W-1:0] dot_out_slot;
  output reg [HFH_FEC_POS_W-1:0] dot_out_pos;
  output reg [HFH_SYN_WORD_IDX_W-1:0] dot_out_word;
  output reg dot_out_buf;
  output wire [HFH_DATA_W-1:0] dot_out_data;

  // PRODUCTS
  wire [COLS*COL_SYN_W-1:0] products;

  genvar c;
  genvar i;
  generate
    for (c = 0; c < COLS; c = c + 1) begin : g_col
      for (i = 0; i < TERMS; i = i + 1) begin : g_term
        hfh_gf_mul u_mul (
            .a(dot_in_wgt[8*i+:8]),
            .b(dot_in_syn[c*COL_SYN_W+8*i+:8]),
            .p(products[c*COL_SYN_W+8*i+:8])
        );
      end
    end
  endgenerate

  // SUMS
  // The 16 products of a column are summed in a tree of their own, and the suspect byte
  // and pair value are registered apart and added after the register, so the stage holds
  // one multiply and a 16-term XOR tree.
  reg [HFH_DATA_W-1:0] sums;
  reg [7:0] sum;
  integer col;
  integer term;

  always @* begin
    for (col = 0; col < COLS; col = col + 1) begin
      sum = 8'd0;
      for (term = 0; term < TERMS; term = term + 1) begin
        sum = sum ^ products[col*COL_SYN_W+8*term+:8];
      end
      sums[8*col+:8] = sum;
    end
  end

  // SUSPECT BYTES AND PAIRS
  // A slow-path suspect adds the value of the column's pair for its position. Only a byte
  // at an even distance from the last erasure value starts a pair, so a value byte that
  // happens to equal the flagged position never matches.
  reg [HFH_DATA_W-1:0] sides;
  reg [7:0] pair_value;
  reg [7:0] flagged_pos;
  reg [COL_SYN_W-1:0] column;
  integer pair_col;
  integer pair_term;

  always @* begin
    flagged_pos = HFH_FEC_PAIR_FLAG | {2'b00, dot_in_pos};
    for (pair_col = 0; pair_col < COLS; pair_col = pair_col + 1) begin
      column = dot_in_syn[pair_col*COL_SYN_W+:COL_SYN_W];
      pair_value = 8'd0;
      for (pair_term = 0; pair_term < TERMS - 1; pair_term = pair_term + 1) begin
        if (dot_in_pair_ok[pair_term] && (column[8*pair_term+:8] == flagged_pos)) begin
          pair_value = pair_value | column[8*(pair_term+1)+:8];
        end
      end
      if (!dot_in_pair_en) pair_value = 8'd0;
      sides[8*pair_col+:8] = pair_value ^ (dot_in_sus_en ? dot_in_sus_bytes[8*pair_col+:8] : 8'd0);
    end
  end

  // OUTPUT REGISTER
  reg [HFH_DATA_W-1:0] sum_q;
  reg [HFH_DATA_W-1:0] side_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dot_out_valid <= 1'b0;
    end else if (clear) begin
      dot_out_valid <= 1'b0;
    end else begin
      dot_out_valid <= dot_in_valid;
    end
  end

  always @(posedge clk) begin
    if (dot_in_valid) begin
      dot_out_slot <= dot_in_slot;
      dot_out_pos  <= dot_in_pos;
      dot_out_word <= dot_in_word;
      dot_out_buf  <= dot_in_buf;
      sum_q        <= sums;
      side_q       <= sides;
    end
  end

  assign dot_out_data = sum_q ^ side_q;

endmodule
