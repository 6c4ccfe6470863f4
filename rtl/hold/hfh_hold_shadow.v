// Hold shadow table: shadows whose check passed while their pending winner is open.

module hfh_hold_shadow (
    clk,
    rst_n,
    clear,
    push_valid,
    push_ready,
    push_data,
    push_channel,
    push_handle,
    push_winner,
    res_valid,
    res_bad,
    res_handle,
    chan_clear_valid,
    chan_clear_channel,
    st_done_valid,
    st_done_handle,
    st_done_ok,
    lost_match,
    lost_channel,
    promote_valid,
    promote_ready,
    promote_data,
    free_valid,
    free_ready,
    free_handle,
    entry_valid,
    entry_channel,
    entry_withhold
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hfh_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Placement request fields, carried through unchanged but for bit 0, the report flag
  parameter integer DATA_W = 8;

  localparam S = HFH_SOURCES;
  localparam H_W = HFH_HANDLE_W;
  localparam ENTRIES = 4;
  localparam E_W = 2;

  input wire clk;
  input wire rst_n;
  input wire clear;

  // NEW SHADOWS
  input wire push_valid;
  output wire push_ready;
  input wire [DATA_W-1:0] push_data;
  input wire [HFH_CH_W-1:0] push_channel;
  input wire [H_W-1:0] push_handle;
  input wire [H_W-1:0] push_winner;

  // CHECKS OF THE WINNERS
  input wire [S-1:0] res_valid;
  input wire [S-1:0] res_bad;
  input wire [S*H_W-1:0] res_handle;
  input wire chan_clear_valid;
  input wire [HFH_CH_W-1:0] chan_clear_channel;

  // STORE FAILURES
  input wire st_done_valid;
  input wire [H_W-1:0] st_done_handle;
  input wire st_done_ok;
  output wire lost_match;  // a kept shadow failed in the store, report it
  output reg [HFH_CH_W-1:0] lost_channel;

  // PROMOTIONS AND FREES
  output wire promote_valid;
  input wire promote_ready;
  output wire [DATA_W-1:0] promote_data;
  output wire free_valid;
  input wire free_ready;
  output wire [H_W-1:0] free_handle;
  output wire [ENTRIES-1:0] entry_valid;
  output reg [ENTRIES*HFH_CH_W-1:0] entry_channel;
  output wire [ENTRIES-1:0] entry_withhold;  // winner failed, its channel waits for it

  // ENTRIES
  reg [ENTRIES-1:0] live_q;
  reg [ENTRIES-1:0] done_q;  // winner resolved
  reg [ENTRIES-1:0] promote_q;  // winner failed, so the shadow becomes a held packet
  reg [ENTRIES-1:0] report_q;  // not yet reported lost
  reg [DATA_W-1:1] data_q[0:ENTRIES-1];
  reg [HFH_CH_W-1:0] channel_q[0:ENTRIES-1];
  reg [H_W-1:0] handle_q[0:ENTRIES-1];
  reg [H_W-1:0] winner_q[0:ENTRIES-1];

  // WINNER CHECKS
  reg [ENTRIES-1:0] hit;
  reg [ENTRIES-1:0] hit_bad;
  reg push_hit;
  reg push_hit_bad;

  always @* begin : b_hit
    integer e;
    integer g;

    push_hit = 1'b0;
    push_hit_bad = 1'b0;
    for (g = 0; g < S; g = g + 1) begin
      if (res_valid[g] && res_handle[g*H_W+:H_W] == push_winner) begin
        push_hit = 1'b1;
        push_hit_bad = res_bad[g];
      end
    end
    for (e = 0; e < ENTRIES; e = e + 1) begin
      hit[e] = 1'b0;
      hit_bad[e] = 1'b0;
      for (g = 0; g < S; g = g + 1) begin
        if (res_valid[g] && live_q[e] && !done_q[e] && res_handle[g*H_W+:H_W] == winner_q[e]) begin
          hit[e] = 1'b1;
          hit_bad[e] = res_bad[g];
        end
      end
    end
  end

  // STORE FAILURES
  // A shadow that its winner's good check or a channel reset frees is not reported.
  reg [ENTRIES-1:0] match;

  always @* begin : b_match
    integer e;

    for (e = 0; e < ENTRIES; e = e + 1) begin
      match[e] = st_done_valid && !st_done_ok && live_q[e] && report_q[e] &&
          handle_q[e] == st_done_handle && !(done_q[e] && !promote_q[e]) &&
          !(hit[e] && !hit_bad[e]) && !(chan_clear_valid && channel_q[e] == chan_clear_channel);
    end
  end

  assign lost_match = |match;

  always @* begin : b_lost_channel
    integer e;

    lost_channel = {HFH_CH_W{1'b0}};
    for (e = 0; e < ENTRIES; e = e + 1) begin
      if (match[e]) begin
        lost_channel = channel_q[e];
      end
    end
  end
  assign entry_withhold = live_q & report_q & ((done_q & promote_q) | (hit & hit_bad));

  // PICKS
  reg [E_W-1:0] free_slot;
  reg free_any;
  reg [E_W-1:0] out_slot;
  reg out_any;

  always @* begin : b_pick
    integer e;

    free_slot = {E_W{1'b0}};
    free_any  = 1'b0;
    out_slot  = {E_W{1'b0}};
    out_any   = 1'b0;
    for (e = ENTRIES - 1; e >= 0; e = e - 1) begin
      if (!live_q[e]) begin
        free_slot = e[E_W-1:0];
        free_any  = 1'b1;
      end
      if (live_q[e] && done_q[e]) begin
        out_slot = e[E_W-1:0];
        out_any  = 1'b1;
      end
    end
  end

  assign push_ready = free_any;
  assign promote_valid = out_any && promote_q[out_slot];
  assign promote_data = {data_q[out_slot], report_q[out_slot] && !match[out_slot]};
  assign free_valid = out_any && !promote_q[out_slot];
  assign free_handle = handle_q[out_slot];

  assign entry_valid = live_q;

  always @* begin : b_entries
    integer e;

    for (e = 0; e < ENTRIES; e = e + 1) begin
      entry_channel[e*HFH_CH_W+:HFH_CH_W] = channel_q[e];
    end
  end

  wire out_taken = (promote_valid && promote_ready) || (free_valid && free_ready);
  wire push_fire = push_valid && free_any;

  always @(posedge clk or negedge rst_n) begin : b_state
    integer e;

    if (!rst_n) begin
      live_q <= {ENTRIES{1'b0}};
      done_q <= {ENTRIES{1'b0}};
      promote_q <= {ENTRIES{1'b0}};
      report_q <= {ENTRIES{1'b0}};
    end else if (clear) begin
      live_q <= {ENTRIES{1'b0}};
      done_q <= {ENTRIES{1'b0}};
      promote_q <= {ENTRIES{1'b0}};
    end else begin
      for (e = 0; e < ENTRIES; e = e + 1) begin
        if (match[e]) begin
          report_q[e] <= 1'b0;
        end
        if (hit[e]) begin
          done_q[e] <= 1'b1;
          promote_q[e] <= hit_bad[e];
        end
        // A channel reset frees the channel's shadows; their winners have resolved.
        if (chan_clear_valid && live_q[e] && channel_q[e] == chan_clear_channel) begin
          done_q[e] <= 1'b1;
          promote_q[e] <= 1'b0;
        end
      end
      if (out_taken) begin
        live_q[out_slot] <= 1'b0;
      end
      if (push_fire) begin
        live_q[free_slot] <= 1'b1;
        done_q[free_slot] <= push_hit;
        promote_q[free_slot] <= push_hit && push_hit_bad;
        report_q[free_slot] <= push_data[0];
      end
    end
  end

  always @(posedge clk) begin
    if (push_fire) begin
      data_q[free_slot] <= push_data[DATA_W-1:1];
      channel_q[free_slot] <= push_channel;
      handle_q[free_slot] <= push_handle;
      winner_q[free_slot] <= push_winner;
    end
  end

endmodule
