// Simulation model of a 1R1W fakeregfile macro of the ASAP7 platform.

module hfh_model_regfile #(
    parameter string NAME   = "fakeregfile",
    parameter int    BITS   = 64,
    parameter int    WORDS  = 64,
    parameter int    ADDR_W = 6
) (
    input  logic              wclk,
    input  logic              rclk,
    input  logic              wen_in,
    input  logic [ADDR_W-1:0] waddr_in,
    input  logic [  BITS-1:0] wdata_in,
    input  logic [  BITS-1:0] wmask_in,
    input  logic              ren_in,
    input  logic [ADDR_W-1:0] raddr_in,
    output logic [  BITS-1:0] rdata_out
);

  logic [BITS-1:0] mem[WORDS];

  initial hfh_macro_model_pkg::note_instance(NAME);

  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
    end
  end

  // A read of the word written in the same cycle is undefined, so the model scrambles it.
  // This relies on rclk and wclk being the same clock.
  always @(posedge rclk) begin
    if (ren_in) begin
      if (wen_in && waddr_in == raddr_in) begin
        rdata_out <= {BITS{1'bx}};
      end else begin
        rdata_out <= mem[raddr_in];
      end
    end
  end

endmodule
