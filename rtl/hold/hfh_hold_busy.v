// Hold channel busy flags: which channels have a kept packet anywhere in the hold unit.

module hfh_hold_busy (
    clk,
    rst_n,
    clear,
    dec_valid,
    dec_action,
    dec_channel,
    slot_kept,
    slot_channel,
    queue_kept,
    queue_kept_channel,
    queue_push,
    queue_push_channel,
    queue_pop,
    replace_valid,
    replace_channel,
    placing,
    seg_any,
    lock,
    shadow_valid,
    shadow_channel,
    pend_valid,
    pend_channel,
    chan_clear_valid,
    chan_clear_channel,
    queue_stale,
    hold_chan_busy
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hfh_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Channels kept in state; smaller only for formal runs
  parameter integer CHANNELS = HFH_CHANNELS;

  localparam S = HFH_SOURCES;
  localparam QUEUE = 4;
  localparam Q_W = 2;
  localparam SHADOWS = 4;
  localparam PENDING = 8;

  input wire clk;
  input wire rst_n;
  input wire clear;

  // DECISIONS AND SOURCE REGISTERS
  input wire [S-1:0] dec_valid;
  input wire [S*HFH_ACT_W-1:0] dec_action;
  input wire [S*HFH_CH_W-1:0] dec_channel;
  input wire [S-1:0] slot_kept;
  input wire [S*HFH_CH_W-1:0] slot_channel;
  input wire [S-1:0] queue_kept;
  input wire [S*HFH_CH_W-1:0] queue_kept_channel;

  // PLACEMENT QUEUE
  input wire queue_push;
  input wire [HFH_CH_W-1:0] queue_push_channel;
  input wire queue_pop;
  input wire replace_valid;
  input wire [HFH_CH_W-1:0] replace_channel;

  // SEGMENTS, OFFERS, SHADOWS AND RELEASES
  input wire [CHANNELS-1:0] placing;
  input wire [CHANNELS-1:0] seg_any;
  input wire [CHANNELS-1:0] lock;
  input wire [SHADOWS-1:0] shadow_valid;
  input wire [SHADOWS*HFH_CH_W-1:0] shadow_channel;
  input wire [PENDING-1:0] pend_valid;
  input wire [PENDING*HFH_CH_W-1:0] pend_channel;

  input wire chan_clear_valid;
  input wire [HFH_CH_W-1:0] chan_clear_channel;
  output wire queue_stale;  // the queue head belongs to a channel reset after its push

  output reg [CHANNELS-1:0] hold_chan_busy;

  // PLACEMENT QUEUE CHANNELS
  // The queue holds only placement requests, so its channels are kept here beside it.
  reg [QUEUE-1:0] queue_valid_q;
  reg [QUEUE-1:0] queue_stale_q;
  reg [QUEUE*HFH_CH_W-1:0] queue_channel_q;
  reg [Q_W-1:0] queue_wr_q;
  reg [Q_W-1:0] queue_rd_q;

  always @(posedge clk or negedge rst_n) begin : b_queue
    integer i;

    if (!rst_n) begin
      queue_valid_q <= {QUEUE{1'b0}};
      queue_stale_q <= {QUEUE{1'b0}};
      queue_wr_q <= {Q_W{1'b0}};
      queue_rd_q <= {Q_W{1'b0}};
    end else if (clear) begin
      queue_valid_q <= {QUEUE{1'b0}};
      queue_stale_q <= {QUEUE{1'b0}};
      queue_wr_q <= {Q_W{1'b0}};
      queue_rd_q <= {Q_W{1'b0}};
    end else begin
      for (i = 0; i < QUEUE; i = i + 1) begin
        if (chan_clear_valid && queue_valid_q[i] &&
            queue_channel_q[i*HFH_CH_W+:HFH_CH_W] == chan_clear_channel) begin
          queue_stale_q[i] <= 1'b1;
        end
      end
      if (queue_pop) begin
        queue_valid_q[queue_rd_q] <= 1'b0;
        queue_rd_q <= queue_rd_q + 1'b1;
      end
      if (queue_push) begin
        queue_valid_q[queue_wr_q] <= 1'b1;
        queue_stale_q[queue_wr_q] <= chan_clear_valid && queue_push_channel == chan_clear_channel;
        queue_wr_q <= queue_wr_q + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (queue_push) begin
      queue_channel_q[queue_wr_q*HFH_CH_W+:HFH_CH_W] <= queue_push_channel;
    end
  end

  assign queue_stale = queue_stale_q[queue_rd_q];

  // CHANNEL DECODE
  // A held decision counts from the next cycle, so the flag rises one cycle after it.
  reg [CHANNELS-1:0] busy_d;

  always @* begin : b_busy
    integer c;
    integer i;

    busy_d = placing | seg_any | lock;
    for (c = 0; c < CHANNELS; c = c + 1) begin
      for (i = 0; i < S; i = i + 1) begin
        if (dec_valid[i] && dec_channel[i*HFH_CH_W+:HFH_CH_W] == c[HFH_CH_W-1:0] &&
            (dec_action[i*HFH_ACT_W+:HFH_ACT_W] == HFH_ACT_HOLD ||
             dec_action[i*HFH_ACT_W+:HFH_ACT_W] == HFH_ACT_SHADOW)) begin
          busy_d[c] = 1'b1;
        end
        if (slot_kept[i] && slot_channel[i*HFH_CH_W+:HFH_CH_W] == c[HFH_CH_W-1:0]) begin
          busy_d[c] = 1'b1;
        end
        if (queue_kept[i] && queue_kept_channel[i*HFH_CH_W+:HFH_CH_W] == c[HFH_CH_W-1:0]) begin
          busy_d[c] = 1'b1;
        end
      end
      for (i = 0; i < QUEUE; i = i + 1) begin
        if (queue_valid_q[i] && queue_channel_q[i*HFH_CH_W+:HFH_CH_W] == c[HFH_CH_W-1:0]) begin
          busy_d[c] = 1'b1;
        end
      end
      for (i = 0; i < SHADOWS; i = i + 1) begin
        if (shadow_valid[i] && shadow_channel[i*HFH_CH_W+:HFH_CH_W] == c[HFH_CH_W-1:0]) begin
          busy_d[c] = 1'b1;
        end
      end
      for (i = 0; i < PENDING; i = i + 1) begin
        if (pend_valid[i] && pend_channel[i*HFH_CH_W+:HFH_CH_W] == c[HFH_CH_W-1:0]) begin
          busy_d[c] = 1'b1;
        end
      end
      if (replace_valid && replace_channel == c[HFH_CH_W-1:0]) begin
        busy_d[c] = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_chan_busy <= {CHANNELS{1'b0}};
    end else if (clear) begin
      hold_chan_busy <= {CHANNELS{1'b0}};
    end else begin
      hold_chan_busy <= busy_d;
    end
  end

endmodule
