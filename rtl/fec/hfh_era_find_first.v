// Index of the lowest set bit, as a balanced tree.

module hfh_era_find_first #(
    parameter integer WIDTH   = 64,
    parameter integer INDEX_W = 6
) (
    input  wire [  WIDTH-1:0] bits,
    output wire [INDEX_W-1:0] index
);

  reg                   node_valid[0:INDEX_W][0:WIDTH-1];
  reg     [INDEX_W-1:0] node_index[0:INDEX_W][0:WIDTH-1];
  integer               level;
  integer               i;

  // Each level halves the nodes, and the right half of a pair sets index bit level.
  always @* begin
    for (level = 0; level <= INDEX_W; level = level + 1) begin
      for (i = 0; i < WIDTH; i = i + 1) begin
        node_valid[level][i] = 1'b0;
        node_index[level][i] = {INDEX_W{1'b0}};
      end
    end
    for (i = 0; i < WIDTH; i = i + 1) begin
      node_valid[0][i] = bits[i];
    end
    for (level = 0; level < INDEX_W; level = level + 1) begin
      for (i = 0; i < (WIDTH >> (level + 1)); i = i + 1) begin
        node_valid[level+1][i] = node_valid[level][2*i] | node_valid[level][2*i+1];
        if (node_valid[level][2*i]) begin
          node_index[level+1][i] = node_index[level][2*i];
        end else begin
          node_index[level+1][i] = node_index[level][2*i+1] | ({{(INDEX_W - 1) {1'b0}}, 1'b1} << level);
        end
      end
    end
  end

  assign index = node_index[INDEX_W][0];

endmodule
