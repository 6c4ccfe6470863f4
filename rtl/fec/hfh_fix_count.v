// Number of set bits of a position mask, added as a tree of pairs.

module hfh_fix_count (
    count_mask,
    count_ones
);

  `include "hfh_fec_defs.vh"

  localparam BITS = HFH_FEC_POSITIONS;
  localparam LEVELS = 6;  // log2 of BITS
  localparam COUNT_W = LEVELS + 1;

  input wire [BITS-1:0] count_mask;
  output wire [COUNT_W-1:0] count_ones;

  // Level l holds BITS >> l partial sums
  wire [BITS*COUNT_W-1:0] sums[0:LEVELS];

  genvar l;
  genvar i;
  generate
    for (i = 0; i < BITS; i = i + 1) begin : g_leaf
      assign sums[0][i*COUNT_W+:COUNT_W] = {{(COUNT_W - 1) {1'b0}}, count_mask[i]};
    end
    for (l = 1; l <= LEVELS; l = l + 1) begin : g_level
      for (i = 0; i < (BITS >> l); i = i + 1) begin : g_pair
        assign sums[l][i*COUNT_W+:COUNT_W] =
            sums[l-1][2*i*COUNT_W+:COUNT_W] + sums[l-1][(2*i+1)*COUNT_W+:COUNT_W];
      end
      assign sums[l][BITS*COUNT_W-1:(BITS>>l)*COUNT_W] = {(BITS - (BITS >> l)) * COUNT_W{1'b0}};
    end
  endgenerate

  assign count_ones = sums[LEVELS][0+:COUNT_W];

endmodule
