// Round-robin pick of one set bit among the 256 range slots.

module hfh_gap_pick (
    request,
    start,
    found,
    index
);

  localparam GROUP = 16;
  localparam GROUPS = 16;
  localparam WIDTH = GROUP * GROUPS;
  localparam INDEX_W = 8;
  localparam PART_W = 4;

  input wire [WIDTH-1:0] request;
  input wire [INDEX_W-1:0] start;
  output wire found;
  output wire [INDEX_W-1:0] index;

  // Lowest set bit of 16, as a 4-bit index
  function [PART_W-1:0] first_of_16;
    input [GROUP-1:0] bits;
    integer i;
    begin
      first_of_16 = {PART_W{1'b0}};
      for (i = GROUP - 1; i >= 0; i = i - 1) begin
        if (bits[i]) begin
          first_of_16 = i[PART_W-1:0];
        end
      end
    end
  endfunction

  // Lowest set bit of 256 in two levels of 16
  function [INDEX_W-1:0] first_of_256;
    input [WIDTH-1:0] bits;
    reg [GROUPS-1:0] any;
    reg [PART_W-1:0] group;
    integer g;
    begin
      for (g = 0; g < GROUPS; g = g + 1) begin
        any[g] = |bits[g*GROUP+:GROUP];
      end
      group = first_of_16(any);
      first_of_256 = {group, first_of_16(bits[group*GROUP+:GROUP])};
    end
  endfunction

  // MASK FROM THE START POINT
  wire [WIDTH-1:0] at_or_after = {WIDTH{1'b1}} << start;
  wire [WIDTH-1:0] masked = request & at_or_after;

  assign found = |request;
  assign index = (|masked) ? first_of_256(masked) : first_of_256(request);

endmodule
