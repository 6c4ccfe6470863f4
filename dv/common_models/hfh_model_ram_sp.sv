// Simulation model of a single-port fakeram macro of the ASAP7 platform.

module hfh_model_ram_sp #(
    parameter string NAME   = "fakeram",
    parameter int    BITS   = 64,
    parameter int    WORDS  = 256,
    parameter int    ADDR_W = 8
) (
    input  logic              clk,
    input  logic              ce_in,
    input  logic              we_in,
    input  logic [ADDR_W-1:0] addr_in,
    input  logic [  BITS-1:0] wd_in,
    output logic [  BITS-1:0] rd_out
);

  logic [BITS-1:0] mem[WORDS];

  initial hfh_macro_model_pkg::note_instance(NAME);

  // The macro does not define its output after a write, so the model scrambles it.
  // The output holds while ce_in is low.
  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
        rd_out <= {BITS{1'bx}};
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

endmodule
