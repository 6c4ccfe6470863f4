// Three-stage delay of a channel report, dropped by clear in any stage.

module hfh_gap_delay (
    clk,
    rst_n,
    clear,
    in_valid,
    in_channel,
    out_valid_f3,
    out_channel_f3
);

  `include "hfh_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire clear;

  input wire in_valid;
  input wire [HFH_CH_W-1:0] in_channel;

  output wire out_valid_f3;
  output wire [HFH_CH_W-1:0] out_channel_f3;

  // DELAY STAGES
  reg                valid_f1;
  reg [HFH_CH_W-1:0] channel_f1;
  reg                valid_f2;
  reg [HFH_CH_W-1:0] channel_f2;
  reg                valid_f3;
  reg [HFH_CH_W-1:0] channel_f3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_f1   <= 1'b0;
      channel_f1 <= {HFH_CH_W{1'b0}};
      valid_f2   <= 1'b0;
      channel_f2 <= {HFH_CH_W{1'b0}};
      valid_f3   <= 1'b0;
      channel_f3 <= {HFH_CH_W{1'b0}};
    end else begin
      valid_f1   <= in_valid & ~clear;
      channel_f1 <= in_channel;
      valid_f2   <= valid_f1 & ~clear;
      channel_f2 <= channel_f1;
      valid_f3   <= valid_f2 & ~clear;
      channel_f3 <= channel_f2;
    end
  end

  assign out_valid_f3   = valid_f3;
  assign out_channel_f3 = channel_f3;

endmodule
