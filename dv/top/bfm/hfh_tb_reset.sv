`timescale 1ps / 1ps

module hfh_tb_reset #(
    parameter int CLOCK_PERIOD = 2778
) (
    input  logic        clk,
    input  logic        request,  // held for one cycle
    input  int unsigned length,
    output logic        rst_n
);

  int unsigned initial_cycles = 8;
  int unsigned power_on_high = 0;

  // POWER-ON RESET
  initial begin
    void'($value$plusargs("reset_cycles=%d", initial_cycles));
    void'($value$plusargs("power_on_high=%d", power_on_high));
    if (initial_cycles == 0) initial_cycles = 1;
    // Start high and fall before the first edge, so every asynchronous reset sees an edge.
    rst_n = 1'b1;
    repeat (power_on_high) @(posedge clk);
    #(CLOCK_PERIOD / 4);
    rst_n = 1'b0;
    repeat (initial_cycles) @(posedge clk);
    rst_n <= 1'b1;
  end

  // RESET PULSES
  // Assertion lands at a random point between two edges to exercise the asynchronous
  // path. Release is aligned to an edge, so rst_n is sampled low for exactly length cycles.
  always @(posedge clk) begin
    if (request && rst_n) begin
      #(1 + $urandom_range(CLOCK_PERIOD - 3));
      rst_n = 1'b0;
      repeat (length == 0 ? 1 : length) @(posedge clk);
      rst_n <= 1'b1;
    end
  end

endmodule
