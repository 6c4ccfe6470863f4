// Synchronous first-word-fall-through FIFO in flops.

module hfh_fifo #(
    parameter integer WIDTH  = 8,
    parameter integer DEPTH  = 4,
    parameter integer ADDR_W = ceil_log2(DEPTH)
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             clear,
    input  wire             push,
    input  wire [WIDTH-1:0] push_data,
    output wire             full,
    input  wire             pop,
    output wire [WIDTH-1:0] pop_data,
    output wire             empty,
    output wire [ ADDR_W:0] count
);

  function integer ceil_log2;
    input integer value;
    integer shifted;
    begin
      ceil_log2 = 0;
      shifted   = value - 1;
      while (shifted > 0) begin
        ceil_log2 = ceil_log2 + 1;
        shifted   = shifted >> 1;
      end
    end
  endfunction

  localparam [ADDR_W:0] FULL_COUNT = DEPTH[ADDR_W:0];

  reg  [ WIDTH-1:0] mem        [0:DEPTH-1];
  reg  [ADDR_W-1:0] wr_ptr_q;
  reg  [ADDR_W-1:0] rd_ptr_q;
  reg  [  ADDR_W:0] count_q;
  reg               full_q;
  reg               empty_q;

  wire              push_en;
  wire              pop_en;
  reg  [  ADDR_W:0] count_next;

  assign push_en = push & ~full_q;
  assign pop_en  = pop & ~empty_q;

  always @* begin
    count_next = count_q;
    if (push_en & ~pop_en) begin
      count_next = count_q + 1'b1;
    end else if (pop_en & ~push_en) begin
      count_next = count_q - 1'b1;
    end
  end

  // POINTERS AND FLAGS
  // Full is set in reset and clear, so no push is taken until the first edge after them.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= {ADDR_W{1'b0}};
      rd_ptr_q <= {ADDR_W{1'b0}};
      count_q  <= {(ADDR_W + 1) {1'b0}};
      full_q   <= 1'b1;
      empty_q  <= 1'b1;
    end else if (clear) begin
      wr_ptr_q <= {ADDR_W{1'b0}};
      rd_ptr_q <= {ADDR_W{1'b0}};
      count_q  <= {(ADDR_W + 1) {1'b0}};
      full_q   <= 1'b1;
      empty_q  <= 1'b1;
    end else begin
      if (push_en) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (pop_en) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      count_q <= count_next;
      full_q  <= (count_next == FULL_COUNT);
      empty_q <= (count_next == {(ADDR_W + 1) {1'b0}});
    end
  end

  // STORAGE
  always @(posedge clk) begin
    if (push_en) begin
      mem[wr_ptr_q] <= push_data;
    end
  end

  assign pop_data = mem[rd_ptr_q];
  assign full     = full_q;
  assign empty    = empty_q;
  assign count    = count_q;

endmodule
