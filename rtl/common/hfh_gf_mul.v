// GF(2^8) multiplier over x^8+x^4+x^3+x^2+1.

module hfh_gf_mul (
    input  wire [7:0] a,
    input  wire [7:0] b,
    output reg  [7:0] p
);

  localparam integer SYMBOL_W = 8;
  localparam integer PRODUCT_W = 2 * SYMBOL_W - 1;

  // x^8 to x^14 reduced modulo 0x11D, x^8 in the low byte
  localparam [(PRODUCT_W-SYMBOL_W)*SYMBOL_W-1:0] REDUCE = 56'h13_87_CD_E8_74_3A_1D;

  reg     [PRODUCT_W-1:0] product;
  integer                 i;
  integer                 j;

  // Carry-less product
  always @* begin
    product = {PRODUCT_W{1'b0}};
    for (i = 0; i < SYMBOL_W; i = i + 1) begin
      product = product ^ (({{(SYMBOL_W - 1) {1'b0}}, a} << i) & {PRODUCT_W{b[i]}});
    end
  end

  // Reduction
  always @* begin
    p = product[SYMBOL_W-1:0];
    for (j = SYMBOL_W; j < PRODUCT_W; j = j + 1) begin
      p = p ^ (REDUCE[(j-SYMBOL_W)*SYMBOL_W+:SYMBOL_W] & {SYMBOL_W{product[j]}});
    end
  end

endmodule
