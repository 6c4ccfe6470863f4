// Three-stage delay of a channel report and its flags, dropped by clear in any stage.

module hfh_gap_delay (
    clk,
    rst_n,
    clear,
    in_valid,
    in_data,
    out_valid_f3,
    out_data_f3
);

  // Channel and flags carried with the report
  parameter integer WIDTH = 6;

  input wire clk;
  input wire rst_n;
  input wire clear;

  input wire in_valid;
  input wire [WIDTH-1:0] in_data;

  output wire out_valid_f3;
  output wire [WIDTH-1:0] out_data_f3;

  // DELAY STAGES
  reg             valid_f1;
  reg [WIDTH-1:0] data_f1;
  reg             valid_f2;
  reg [WIDTH-1:0] data_f2;
  reg             valid_f3;
  reg [WIDTH-1:0] data_f3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_f1 <= 1'b0;
      data_f1  <= {WIDTH{1'b0}};
      valid_f2 <= 1'b0;
      data_f2  <= {WIDTH{1'b0}};
      valid_f3 <= 1'b0;
      data_f3  <= {WIDTH{1'b0}};
    end else begin
      valid_f1 <= in_valid & ~clear;
      data_f1  <= in_data;
      valid_f2 <= valid_f1 & ~clear;
      data_f2  <= data_f1;
      valid_f3 <= valid_f2 & ~clear;
      data_f3  <= data_f2;
    end
  end

  assign out_valid_f3 = valid_f3;
  assign out_data_f3  = data_f3;

endmodule
