// The 16 locator powers of a placed copy, returned to its line with the placement.

module hfh_syn_power (
    clk,
    rst_n,
    clear,
    dec_valid,
    dec_line,
    dec_entry,
    dec_placed,
    dec_added,
    dec_slot,
    dec_pos,
    dec_epoch,
    dec_m,
    dec_bm,
    res_valid,
    res_entry,
    res_placed,
    res_added,
    res_slot,
    res_pos,
    res_powers,
    res_epoch
);

  `include "hfh_defs.vh"

  localparam LINES = 3;
  localparam LINE_W = 2;
  localparam ENTRY_W = 3;
  localparam SLOT_W = HFH_SLOT_W;
  localparam POS_W = HFH_FEC_POS_W;
  localparam EPOCH_W = 4;
  localparam SYNDROMES = HFH_SYN_PER_COL;
  localparam POWERS_W = 8 * SYNDROMES;
  localparam FOLD_W = 9;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire dec_valid;
  input wire [LINE_W-1:0] dec_line;
  input wire [ENTRY_W-1:0] dec_entry;
  input wire dec_placed;
  input wire dec_added;
  input wire [SLOT_W-1:0] dec_slot;
  input wire [POS_W-1:0] dec_pos;
  input wire [EPOCH_W-1:0] dec_epoch;
  input wire [POS_W-1:0] dec_m;
  input wire [13:0] dec_bm;

  output reg [LINES-1:0] res_valid;
  output reg [ENTRY_W-1:0] res_entry;
  output reg res_placed;
  output reg res_added;
  output reg [SLOT_W-1:0] res_slot;
  output reg [POS_W-1:0] res_pos;
  output reg [POWERS_W-1:0] res_powers;
  output reg [EPOCH_W-1:0] res_epoch;

  // EXPONENTS
  // (b+i)(n-1-p) for i from 0 to 15 is at most 270 x 63, so the exponent is taken modulo
  // 255 by folding the high byte onto the low byte twice. hfh_gf_pow maps 255 to 1.
  reg [SYNDROMES*FOLD_W-1:0] fold;
  reg [14:0] exponent;

  always @* begin : exponents
    integer i;
    for (i = 0; i < SYNDROMES; i = i + 1) begin
      exponent = {1'b0, dec_bm} + i[3:0] * dec_m;
      fold[i*FOLD_W+:FOLD_W] = {1'b0, exponent[7:0]} + {2'b00, exponent[14:8]};
    end
  end

  reg fold_valid;
  reg [LINE_W-1:0] fold_line;
  reg [ENTRY_W-1:0] fold_entry;
  reg fold_placed;
  reg fold_added;
  reg [SLOT_W-1:0] fold_slot;
  reg [POS_W-1:0] fold_pos;
  reg [EPOCH_W-1:0] fold_epoch;
  reg [SYNDROMES*FOLD_W-1:0] fold_q;

  // POWERS
  wire [SYNDROMES*8-1:0] power_exp;
  wire [POWERS_W-1:0] powers;

  genvar gi;
  generate
    for (gi = 0; gi < SYNDROMES; gi = gi + 1) begin : g_power
      assign power_exp[gi*8+:8] = fold_q[gi*FOLD_W+:8] + {7'd0, fold_q[gi*FOLD_W+8]};
      hfh_gf_pow u_pow (
          .e(power_exp[gi*8+:8]),
          .p(powers[gi*8+:8])
      );
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fold_valid <= 1'b0;
      fold_line <= {LINE_W{1'b0}};
      fold_entry <= {ENTRY_W{1'b0}};
      fold_placed <= 1'b0;
      fold_added <= 1'b0;
      fold_slot <= {SLOT_W{1'b0}};
      fold_pos <= {POS_W{1'b0}};
      fold_epoch <= {EPOCH_W{1'b0}};
      fold_q <= {(SYNDROMES * FOLD_W) {1'b0}};
      res_valid <= {LINES{1'b0}};
      res_entry <= {ENTRY_W{1'b0}};
      res_placed <= 1'b0;
      res_added <= 1'b0;
      res_slot <= {SLOT_W{1'b0}};
      res_pos <= {POS_W{1'b0}};
      res_powers <= {POWERS_W{1'b0}};
      res_epoch <= {EPOCH_W{1'b0}};
    end else if (clear) begin
      fold_valid <= 1'b0;
      res_valid  <= {LINES{1'b0}};
    end else begin
      fold_valid <= dec_valid;
      fold_line <= dec_line;
      fold_entry <= dec_entry;
      fold_placed <= dec_placed;
      fold_added <= dec_added;
      fold_slot <= dec_slot;
      fold_pos <= dec_pos;
      fold_epoch <= dec_epoch;
      fold_q <= fold;

      res_valid <= {LINES{1'b0}};
      if (fold_valid) begin
        res_valid[fold_line] <= 1'b1;
        res_entry <= fold_entry;
        res_placed <= fold_placed;
        res_added <= fold_added;
        res_slot <= fold_slot;
        res_pos <= fold_pos;
        res_powers <= powers;
        res_epoch <= fold_epoch;
      end
    end
  end

endmodule
