// Simulation model of the ASAP7 macro fakeregfile_32x46.

module fakeregfile_32x46 (
    input  logic        wclk,
    input  logic        rclk,
    input  logic        wen_in,
    input  logic [ 4:0] waddr_in,
    input  logic [45:0] wdata_in,
    input  logic [45:0] wmask_in,
    input  logic        ren_in,
    input  logic [ 4:0] raddr_in,
    output logic [45:0] rdata_out
);

  hfh_model_regfile #(
      .NAME  ("fakeregfile_32x46"),
      .BITS  (46),
      .WORDS (32),
      .ADDR_W(5)
  ) u_model (
      .wclk     (wclk),
      .rclk     (rclk),
      .wen_in   (wen_in),
      .waddr_in (waddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in),
      .ren_in   (ren_in),
      .raddr_in (raddr_in),
      .rdata_out(rdata_out)
  );

endmodule
