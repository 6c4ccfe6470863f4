// Per-channel diversion epoch, read for the stage 1 headers and toggled by applied diversions.

module hfh_arb_epoch (
    clk,
    rst_n,
    clear,
    read_channel,
    read_epoch,
    toggle_valid,
    toggle_channel,
    chan_clear_valid,
    chan_clear_channel
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hfh_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter integer CHANNELS = HFH_CHANNELS;

  localparam L = HFH_LINES;

  input wire clk;
  input wire rst_n;
  input wire clear;

  // STAGE 1 READS
  input wire [L*HFH_CH_W-1:0] read_channel;
  output reg [L-1:0] read_epoch;

  // TOGGLE AND CHANNEL CLEAR
  input wire toggle_valid;
  input wire [HFH_CH_W-1:0] toggle_channel;
  input wire chan_clear_valid;
  input wire [HFH_CH_W-1:0] chan_clear_channel;

  reg  [CHANNELS-1:0] epoch_q;
  wire [CHANNELS-1:0] toggle_we;
  wire [CHANNELS-1:0] clear_we;

  // READS
  // A header decided in the cycle of its channel's clear already belongs to the cleared
  // channel, so it reads 0. A toggle never meets a header of its channel in stage 1.
  always @* begin : b_read
    integer i;
    reg [HFH_CH_W-1:0] channel;

    for (i = 0; i < L; i = i + 1) begin
      channel = read_channel[i*HFH_CH_W+:HFH_CH_W];
      read_epoch[i] = epoch_q[channel] && !(chan_clear_valid && chan_clear_channel == channel);
    end
  end

  // WRITE ENABLES
  hfh_onehot #(
      .INDEX_W(HFH_CH_W),
      .WIDTH  (CHANNELS)
  ) u_toggle_we (
      .enable(toggle_valid),
      .index (toggle_channel),
      .onehot(toggle_we)
  );

  hfh_onehot #(
      .INDEX_W(HFH_CH_W),
      .WIDTH  (CHANNELS)
  ) u_clear_we (
      .enable(chan_clear_valid),
      .index (chan_clear_channel),
      .onehot(clear_we)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_q <= {CHANNELS{1'b0}};
    end else if (clear) begin
      epoch_q <= {CHANNELS{1'b0}};
    end else begin
      epoch_q <= (epoch_q ^ toggle_we) & ~clear_we;
    end
  end

endmodule
