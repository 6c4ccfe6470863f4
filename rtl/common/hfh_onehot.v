// One-hot decode of an index, all zero while the enable is low.

module hfh_onehot (
    enable,
    index,
    onehot
);

  parameter integer INDEX_W = 6;
  parameter integer WIDTH = 64;  // at most 2**INDEX_W, an index at or above it selects nothing

  input wire enable;
  input wire [INDEX_W-1:0] index;
  output reg [WIDTH-1:0] onehot;

  always @* begin : b_decode
    integer i;

    for (i = 0; i < WIDTH; i = i + 1) begin
      onehot[i] = enable && index == i[INDEX_W-1:0];
    end
  end

endmodule
