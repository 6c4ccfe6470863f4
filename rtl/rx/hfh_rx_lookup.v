// Channel table match of one line: parallel compare and OR-encoder, then the registered result.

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
  // The lowest matching entry wins. It is isolated with a log-depth prefix OR and
  // encoded with OR trees, so the stage has no priority chain.
  localparam LEVELS = 6;

  wire [           HFH_CHANNELS-1:0] match;
  wire [(LEVELS+1)*HFH_CHANNELS-1:0] below;  // level l: a match among the 2^l entries beneath
  wire [           HFH_CHANNELS-1:0] lowest;

  genvar e;
  genvar l;
  generate
    for (e = 0; e < HFH_CHANNELS; e = e + 1) begin : g_entry
      assign match[e] = tbl_valid[e] &
                        (tbl_addr[e*ADDR_W+:ADDR_W] == key_addr) &
                        (tbl_port[e*PORT_W+:PORT_W] == key_port);
    end

    assign below[0+:HFH_CHANNELS] = {match[HFH_CHANNELS-2:0], 1'b0};
    for (l = 0; l < LEVELS; l = l + 1) begin : g_level
      assign below[(l+1)*HFH_CHANNELS+:HFH_CHANNELS] = below[l*HFH_CHANNELS+:HFH_CHANNELS] |
          (below[l*HFH_CHANNELS+:HFH_CHANNELS] << (1 << l));
    end
  endgenerate

  assign lowest = match & ~below[LEVELS*HFH_CHANNELS+:HFH_CHANNELS];

  // ENCODER
  // Channel bit b is the OR of the entries whose number has bit b set.
  function [HFH_CHANNELS-1:0] entries_with_bit;
    input integer bit_index;
    integer entry;
    begin
      entries_with_bit = {HFH_CHANNELS{1'b0}};
      for (entry = 0; entry < HFH_CHANNELS; entry = entry + 1) begin
        entries_with_bit[entry] = ((entry >> bit_index) % 2) == 1;
      end
    end
  endfunction

  wire [      HFH_CH_W-1:0] encode_channel;
  wire [HFH_PROF_IDX_W-1:0] encode_prof;

  genvar c;
  generate
    for (c = 0; c < HFH_CH_W; c = c + 1) begin : g_channel_bit
      assign encode_channel[c] = |(lowest & entries_with_bit(c));
    end

    for (c = 0; c < HFH_PROF_IDX_W; c = c + 1) begin : g_prof_bit
      wire [HFH_CHANNELS-1:0] prof_bit;

      for (e = 0; e < HFH_CHANNELS; e = e + 1) begin : g_prof_entry
        assign prof_bit[e] = chan_prof[e*HFH_PROF_IDX_W+c];
      end

      assign encode_prof[c] = |(lowest & prof_bit);
    end
  endgenerate

  reg                      found_q;
  reg [      HFH_CH_W-1:0] channel_q;
  reg [HFH_PROF_IDX_W-1:0] prof_q;
  reg                      encode_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      found_q   <= 1'b0;
      channel_q <= {HFH_CH_W{1'b0}};
      prof_q    <= {HFH_PROF_IDX_W{1'b0}};
      encode_q  <= 1'b0;
    end else if (clear) begin
      found_q   <= 1'b0;
      channel_q <= {HFH_CH_W{1'b0}};
      prof_q    <= {HFH_PROF_IDX_W{1'b0}};
      encode_q  <= 1'b0;
    end else begin
      if (key_valid) begin
        found_q   <= |match;
        channel_q <= encode_channel;
        prof_q    <= encode_prof;
      end
      encode_q <= key_valid;
    end
  end

  assign lk_found   = found_q;
  assign lk_channel = channel_q;
  assign lk_prof    = prof_q;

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
