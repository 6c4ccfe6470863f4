// Channel table match of one line: parallel compare, then a registered-input encoder.

module hfh_rx_lookup (
    clk,
    rst_n,
    clear,
    frame_start,
    key_valid,
    key_addr,
    key_port,
    tbl_addr,
    tbl_port,
    tbl_valid,
    chan_prof,
    lk_found,
    lk_channel,
    lk_prof,
    lk_ready_q,
    lk_channel_q,
    lk_prof_q
);

  `include "hfh_defs.vh"

  localparam ADDR_W = 32;
  localparam PORT_W = 16;
  localparam GROUPS = HFH_CHANNELS / 8;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire frame_start;  // first beat of a frame in the compare stage
  input wire key_valid;
  input wire [ADDR_W-1:0] key_addr;
  input wire [PORT_W-1:0] key_port;
  input wire [HFH_CHANNELS*ADDR_W-1:0] tbl_addr;
  input wire [HFH_CHANNELS*PORT_W-1:0] tbl_port;
  input wire [HFH_CHANNELS-1:0] tbl_valid;
  input wire [HFH_CHANNELS*HFH_PROF_IDX_W-1:0] chan_prof;
  output wire lk_found;
  output wire [HFH_CH_W-1:0] lk_channel;
  output wire [HFH_PROF_IDX_W-1:0] lk_prof;
  output reg lk_ready_q;  // registered result below belongs to the current frame
  output reg [HFH_CH_W-1:0] lk_channel_q;
  output reg [HFH_PROF_IDX_W-1:0] lk_prof_q;

  // COMPARE STAGE
  wire [HFH_CHANNELS-1:0] match;
  reg  [HFH_CHANNELS-1:0] hit_q;
  reg                     encode_q;

  genvar e;
  generate
    for (e = 0; e < HFH_CHANNELS; e = e + 1) begin : g_entry
      assign match[e] = tbl_valid[e] &
                        (tbl_addr[e*ADDR_W+:ADDR_W] == key_addr) &
                        (tbl_port[e*PORT_W+:PORT_W] == key_port);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hit_q    <= {HFH_CHANNELS{1'b0}};
      encode_q <= 1'b0;
    end else if (clear) begin
      hit_q    <= {HFH_CHANNELS{1'b0}};
      encode_q <= 1'b0;
    end else begin
      if (key_valid) hit_q <= match;
      encode_q <= key_valid;
    end
  end

  // ENCODER
  // Lowest set bit of each group of eight, then the lowest group.
  function [2:0] lowest8;
    input [7:0] bits;
    integer i;
    begin
      lowest8 = 3'd0;
      for (i = 7; i >= 0; i = i - 1) begin
        if (bits[i]) lowest8 = i[2:0];
      end
    end
  endfunction

  wire [  GROUPS-1:0] group_any;
  wire [GROUPS*3-1:0] group_low;

  genvar g;
  generate
    for (g = 0; g < GROUPS; g = g + 1) begin : g_group
      assign group_any[g]      = |hit_q[g*8+:8];
      assign group_low[g*3+:3] = lowest8(hit_q[g*8+:8]);
    end
  endgenerate

  wire [2:0] group_sel;

  assign group_sel  = lowest8(group_any);
  assign lk_found   = |group_any;
  assign lk_channel = {group_sel, group_low[group_sel*3+:3]};
  assign lk_prof    = chan_prof[lk_channel*HFH_PROF_IDX_W+:HFH_PROF_IDX_W];

  // RESULT REGISTER
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lk_ready_q   <= 1'b0;
      lk_channel_q <= {HFH_CH_W{1'b0}};
      lk_prof_q    <= {HFH_PROF_IDX_W{1'b0}};
    end else if (clear) begin
      lk_ready_q   <= 1'b0;
      lk_channel_q <= {HFH_CH_W{1'b0}};
      lk_prof_q    <= {HFH_PROF_IDX_W{1'b0}};
    end else begin
      // A frame cut short in its port beat can end before its encode cycle, so the
      // next frame's start wins.
      if (encode_q) begin
        lk_channel_q <= lk_channel;
        lk_prof_q    <= lk_prof;
      end
      if (frame_start) lk_ready_q <= 1'b0;
      else if (encode_q) lk_ready_q <= 1'b1;
    end
  end

endmodule
