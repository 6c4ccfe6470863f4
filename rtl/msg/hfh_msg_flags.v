// Per-channel pending session and gap flags shared by the lanes.

module hfh_msg_flags (
    clk,
    rst_n,
    clear,
    lane_channel,
    lane_pending,
    lane_write,
    lane_write_channel,
    lane_keep,
    lane_set,
    chan_clear_valid,
    chan_clear_channel
);

  `include "hfh_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire clear;

  input wire [HFH_LANES*HFH_CH_W-1:0] lane_channel;
  output wire [HFH_LANES*2-1:0] lane_pending;  // {session, gap} per lane
  input wire [HFH_LANES-1:0] lane_write;
  input wire [HFH_LANES*HFH_CH_W-1:0] lane_write_channel;
  input wire [HFH_LANES*2-1:0] lane_keep;
  input wire [HFH_LANES*2-1:0] lane_set;
  input wire chan_clear_valid;
  input wire [HFH_CH_W-1:0] chan_clear_channel;

  reg [HFH_CHANNELS-1:0] gap_q;
  reg [HFH_CHANNELS-1:0] session_q;
  reg [HFH_CHANNELS-1:0] gap_next;
  reg [HFH_CHANNELS-1:0] session_next;

  integer lane;
  integer channel;

  // UPDATE
  // A channel has packets in one lane at a time, so at most one lane writes a channel in a
  // cycle. Lanes are applied in order all the same, and the channel clear comes last.
  always @* begin
    gap_next     = gap_q;
    session_next = session_q;
    for (lane = 0; lane < HFH_LANES; lane = lane + 1) begin
      for (channel = 0; channel < HFH_CHANNELS; channel = channel + 1) begin
        if (lane_write[lane] && (lane_write_channel[lane*HFH_CH_W+:HFH_CH_W] == channel[HFH_CH_W-1:0])) begin
          gap_next[channel] = (gap_next[channel] & lane_keep[lane*2]) | lane_set[lane*2];
          session_next[channel] = (session_next[channel] & lane_keep[lane*2+1]) |
              lane_set[lane*2+1];
        end
      end
    end
    for (channel = 0; channel < HFH_CHANNELS; channel = channel + 1) begin
      if (chan_clear_valid && (chan_clear_channel == channel[HFH_CH_W-1:0])) begin
        gap_next[channel]     = 1'b0;
        session_next[channel] = 1'b0;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_q     <= {HFH_CHANNELS{1'b0}};
      session_q <= {HFH_CHANNELS{1'b0}};
    end else if (clear) begin
      gap_q     <= {HFH_CHANNELS{1'b0}};
      session_q <= {HFH_CHANNELS{1'b0}};
    end else begin
      gap_q     <= gap_next;
      session_q <= session_next;
    end
  end

  // READ
  genvar g;
  generate
    for (g = 0; g < HFH_LANES; g = g + 1) begin : g_read
      assign lane_pending[g*2]   = gap_q[lane_channel[g*HFH_CH_W+:HFH_CH_W]];
      assign lane_pending[g*2+1] = session_q[lane_channel[g*HFH_CH_W+:HFH_CH_W]];
    end
  endgenerate

endmodule
