// Hold session switch: new-session packets kept apart until their channel's old session drains.

module hfh_hold_session (
    clk,
    rst_n,
    clear,
    push_valid,
    push_ready,
    push_data,
    push_handle,
    push_channel,
    push_first,
    push_top,
    table_room,
    started,
    drain,
    drain_wake_valid,
    drain_wake_channel,
    dec_new,
    dec_channel,
    slot_open,
    slot_calc,
    slot_channel,
    slot_first,
    old_busy,
    arb_wake,
    chan_clear_valid,
    chan_clear_channel,
    offer_valid,
    offer_data,
    offer_taken,
    offer_wait,
    grant_valid,
    grant_action,
    promote_valid,
    promote_ready,
    promote_data,
    free_valid,
    free_ready,
    free_handle
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hfh_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Channels kept in state; smaller only for formal runs
  parameter integer CHANNELS = HFH_CHANNELS;
  // Placement request fields, carried through unchanged
  parameter integer DATA_W = 8;

  localparam S = HFH_SOURCES;
  localparam H_W = HFH_HANDLE_W;
  localparam ENTRIES = 8;
  localparam E_W = 3;
  localparam ST_W = 3;
  localparam [ST_W-1:0] ST_IDLE = 3'd0;
  localparam [ST_W-1:0] ST_SCAN = 3'd1;
  localparam [ST_W-1:0] ST_CHECK = 3'd2;
  localparam [ST_W-1:0] ST_OFFER = 3'd3;
  localparam [ST_W-1:0] ST_WAIT = 3'd4;

  input wire clk;
  input wire rst_n;
  input wire clear;

  // SETTLED NEW-SESSION PACKETS
  input wire push_valid;
  output wire push_ready;
  input wire [DATA_W-1:0] push_data;
  input wire [H_W-1:0] push_handle;
  input wire [HFH_CH_W-1:0] push_channel;
  input wire [HFH_SEQ_W-1:0] push_first;
  input wire [2:0] push_top;
  output wire table_room;
  output reg [CHANNELS-1:0] started;  // the channel's first new-session packet was granted
  output reg [CHANNELS-1:0] drain;  // switch committed, old session draining
  output reg drain_wake_valid;
  output reg [HFH_CH_W-1:0] drain_wake_channel;

  // NEW-SESSION PACKETS NOT YET IN THE TABLE
  input wire [S-1:0] dec_new;  // decided this cycle
  input wire [S*HFH_CH_W-1:0] dec_channel;
  input wire [S-1:0] slot_open;
  input wire [S-1:0] slot_calc;
  input wire [S*HFH_CH_W-1:0] slot_channel;
  input wire [S*HFH_SEQ_W-1:0] slot_first;

  // CHANNEL STATE
  input wire [CHANNELS-1:0] old_busy;
  input wire [HFH_CHANNELS-1:0] arb_wake;
  input wire chan_clear_valid;
  input wire [HFH_CH_W-1:0] chan_clear_channel;

  // START OFFER
  output wire offer_valid;
  output wire [DATA_W-1:0] offer_data;
  input wire offer_taken;
  output wire offer_wait;  // a start offer waits for its grant
  input wire grant_valid;
  input wire [HFH_ACT_W-1:0] grant_action;

  // PLACEMENTS AFTER THE START, FREES
  output wire promote_valid;
  input wire promote_ready;
  output wire [DATA_W-1:0] promote_data;
  output wire free_valid;
  input wire free_ready;
  output wire [H_W-1:0] free_handle;

  function seq_before;
    input [HFH_SEQ_W-1:0] a;
    input [HFH_SEQ_W-1:0] b;
    input [2:0] top;
    reg [HFH_SEQ_W-1:0] diff;
    begin
      diff = a - b;
      seq_before = diff[{top, 3'b111}];
    end
  endfunction

  // ENTRIES
  reg [ENTRIES-1:0] live_q;
  reg [ENTRIES-1:0] drop_q;  // freed at a channel reset or a discard
  reg [DATA_W-1:0] data_q[0:ENTRIES-1];
  reg [H_W-1:0] handle_q[0:ENTRIES-1];
  reg [HFH_CH_W-1:0] channel_q[0:ENTRIES-1];
  reg [HFH_SEQ_W-1:0] first_q[0:ENTRIES-1];
  reg [2:0] top_q[0:ENTRIES-1];
  reg [CHANNELS-1:0] wait_q;  // start answered HOLD, retried after a wake

  // ENTRY PICKS
  // Free entry for a push, entry to promote, entry to free, and the first entry whose
  // channel may start.
  reg [E_W-1:0] push_slot;
  reg push_any;
  reg [E_W-1:0] promote_slot;
  reg promote_any;
  reg [E_W-1:0] drop_slot;
  reg drop_any;
  reg [E_W-1:0] ready_slot;
  reg ready_any;
  reg [ENTRIES-1:0] entry_started;
  reg [ENTRIES-1:0] entry_ready;

  always @* begin : b_pick
    integer e;

    push_slot = {E_W{1'b0}};
    push_any = 1'b0;
    promote_slot = {E_W{1'b0}};
    promote_any = 1'b0;
    drop_slot = {E_W{1'b0}};
    drop_any = 1'b0;
    ready_slot = {E_W{1'b0}};
    ready_any = 1'b0;
    for (e = 0; e < ENTRIES; e = e + 1) begin
      entry_started[e] = started[channel_q[e]];
      entry_ready[e]   = drain[channel_q[e]] && !old_busy[channel_q[e]] && !wait_q[channel_q[e]];
    end
    for (e = ENTRIES - 1; e >= 0; e = e - 1) begin
      if (!live_q[e]) begin
        push_slot = e[E_W-1:0];
        push_any  = 1'b1;
      end
      if (live_q[e] && !drop_q[e] && entry_started[e]) begin
        promote_slot = e[E_W-1:0];
        promote_any  = 1'b1;
      end
      if (live_q[e] && drop_q[e]) begin
        drop_slot = e[E_W-1:0];
        drop_any  = 1'b1;
      end
      if (live_q[e] && !drop_q[e] && entry_ready[e]) begin
        ready_slot = e[E_W-1:0];
        ready_any  = 1'b1;
      end
    end
  end

  assign push_ready = push_any;
  assign table_room = push_any;

  // START SEARCH
  // A start is rare, so the lowest entry of the channel is found by a scan of one entry a
  // cycle. New-session packets of the channel still in a source register are compared in
  // every later cycle, one whose first is not known yet counts as below, and the search
  // starts again when one enters the table, because the scan may have passed its entry.
  reg [ST_W-1:0] state_q;
  reg [E_W-1:0] cand_q;
  reg [E_W-1:0] scan_q;
  reg [HFH_CH_W-1:0] chan_q;
  reg [HFH_SEQ_W-1:0] cand_first_q;
  reg [2:0] cand_top_q;
  reg [S-1:0] open_below_q;
  reg restart_q;  // a packet of the searched channel entered the table during the search

  wire scan_lower = live_q[scan_q] && !drop_q[scan_q] && channel_q[scan_q] == chan_q && seq_before(
      first_q[scan_q], cand_first_q, cand_top_q
  );
  wire cand_ok = live_q[cand_q] && !drop_q[cand_q] && drain[chan_q] && !old_busy[chan_q] &&
      !wait_q[chan_q];

  reg [S-1:0] open_below;
  reg open_now;  // a packet of the channel whose first is not known yet, seen at once

  always @* begin : b_open
    integer g;

    open_now = 1'b0;
    for (g = 0; g < S; g = g + 1) begin
      open_below[g] = slot_channel[g*HFH_CH_W+:HFH_CH_W] == chan_q && (slot_calc[g] ||
          (slot_open[g] && seq_before(slot_first[g*HFH_SEQ_W+:HFH_SEQ_W], cand_first_q, cand_top_q))
          );
      if ((dec_new[g] && dec_channel[g*HFH_CH_W+:HFH_CH_W] == chan_q) ||
          (slot_calc[g] && slot_channel[g*HFH_CH_W+:HFH_CH_W] == chan_q)) begin
        open_now = 1'b1;
      end
    end
  end

  assign offer_valid = state_q == ST_OFFER && cand_ok && !(|open_below_q) && !restart_q &&
      !open_now;
  assign offer_data = data_q[cand_q];
  assign offer_wait = state_q == ST_WAIT;

  // OUTPUTS TO PLACEMENT AND FREES
  assign promote_valid = promote_any;
  assign promote_data = data_q[promote_slot];
  assign free_valid = drop_any;
  assign free_handle = handle_q[drop_slot];

  wire push_fire = push_valid && push_any;
  wire promote_fire = promote_any && promote_ready;
  wire drop_fire = drop_any && free_ready;
  wire grant_direct = state_q == ST_WAIT && grant_valid && grant_action == HFH_ACT_DIRECT;
  wire grant_hold = state_q == ST_WAIT && grant_valid && grant_action == HFH_ACT_HOLD;
  wire grant_drop = state_q == ST_WAIT && grant_valid && !grant_direct && !grant_hold;

  // ENTRY STATE
  always @(posedge clk or negedge rst_n) begin : b_entries
    integer e;

    if (!rst_n) begin
      live_q <= {ENTRIES{1'b0}};
      drop_q <= {ENTRIES{1'b0}};
    end else if (clear) begin
      live_q <= {ENTRIES{1'b0}};
      drop_q <= {ENTRIES{1'b0}};
    end else begin
      for (e = 0; e < ENTRIES; e = e + 1) begin
        if (chan_clear_valid && live_q[e] && channel_q[e] == chan_clear_channel) begin
          drop_q[e] <= 1'b1;
        end
      end
      if (grant_drop) begin
        drop_q[cand_q] <= 1'b1;
      end
      if (grant_direct) begin
        live_q[cand_q] <= 1'b0;
      end
      if (promote_fire) begin
        live_q[promote_slot] <= 1'b0;
      end
      if (drop_fire) begin
        live_q[drop_slot] <= 1'b0;
      end
      if (push_fire) begin
        live_q[push_slot] <= 1'b1;
        drop_q[push_slot] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (push_fire) begin
      data_q[push_slot] <= push_data;
      handle_q[push_slot] <= push_handle;
      channel_q[push_slot] <= push_channel;
      first_q[push_slot] <= push_first;
      top_q[push_slot] <= push_top;
    end
  end

  // SEARCH STATE
  wire searching = state_q == ST_SCAN || state_q == ST_CHECK || state_q == ST_OFFER;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q   <= ST_IDLE;
      restart_q <= 1'b0;
    end else if (clear) begin
      state_q   <= ST_IDLE;
      restart_q <= 1'b0;
    end else begin
      restart_q <= searching && push_fire && push_channel == chan_q && !restart_q;
      case (state_q)
        ST_IDLE: begin
          if (ready_any) begin
            state_q <= ST_SCAN;
          end
        end
        ST_SCAN: begin
          if (restart_q) begin
            state_q <= ST_IDLE;
          end else if (scan_q == ENTRIES[E_W-1:0] - 1'b1) begin
            state_q <= ST_CHECK;
          end
        end
        ST_CHECK: begin
          state_q <= (|open_below_q) || !cand_ok || restart_q ? ST_IDLE : ST_OFFER;
        end
        ST_OFFER: begin
          if (offer_taken) begin
            state_q <= ST_WAIT;
          end else if (!cand_ok || (|open_below_q) || restart_q) begin
            state_q <= ST_IDLE;
          end
        end
        default: begin
          if (grant_valid) begin
            state_q <= ST_IDLE;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (state_q == ST_IDLE) begin
      cand_q <= ready_slot;
      chan_q <= channel_q[ready_slot];
      cand_first_q <= first_q[ready_slot];
      cand_top_q <= top_q[ready_slot];
      scan_q <= {E_W{1'b0}};
    end
    if (state_q == ST_SCAN) begin
      scan_q <= scan_q + 1'b1;
      if (scan_lower) begin
        cand_q <= scan_q;
        cand_first_q <= first_q[scan_q];
      end
    end
    open_below_q <= open_below;
  end

  // CHANNEL FLAGS
  // The first new-session packet kept starts the drain of its channel. The drain ends at
  // the start grant, and the channel counts as started until its last kept new-session
  // packet has been placed.
  reg [CHANNELS-1:0] left_any;

  always @* begin : b_left
    integer c;
    integer e;
    integer g;

    left_any = {CHANNELS{1'b0}};
    for (c = 0; c < CHANNELS; c = c + 1) begin
      for (e = 0; e < ENTRIES; e = e + 1) begin
        if (live_q[e] && channel_q[e] == c[HFH_CH_W-1:0]) begin
          left_any[c] = 1'b1;
        end
      end
      for (g = 0; g < S; g = g + 1) begin
        if (slot_open[g] && slot_channel[g*HFH_CH_W+:HFH_CH_W] == c[HFH_CH_W-1:0]) begin
          left_any[c] = 1'b1;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin : b_flags
    integer c;

    if (!rst_n) begin
      started <= {CHANNELS{1'b0}};
      drain <= {CHANNELS{1'b0}};
      wait_q <= {CHANNELS{1'b0}};
      drain_wake_valid <= 1'b0;
      drain_wake_channel <= {HFH_CH_W{1'b0}};
    end else if (clear) begin
      started <= {CHANNELS{1'b0}};
      drain <= {CHANNELS{1'b0}};
      wait_q <= {CHANNELS{1'b0}};
      drain_wake_valid <= 1'b0;
    end else begin
      drain_wake_valid   <= push_fire && !drain[push_channel];
      drain_wake_channel <= push_channel;
      for (c = 0; c < CHANNELS; c = c + 1) begin
        if (chan_clear_valid && chan_clear_channel == c[HFH_CH_W-1:0]) begin
          started[c] <= 1'b0;
          drain[c]   <= 1'b0;
          wait_q[c]  <= 1'b0;
        end else begin
          if (grant_direct && chan_q == c[HFH_CH_W-1:0]) begin
            started[c] <= 1'b1;
            drain[c]   <= 1'b0;
          end else if (!left_any[c]) begin
            started[c] <= 1'b0;
          end
          if (push_fire && push_channel == c[HFH_CH_W-1:0] && !started[c] &&
              !(grant_direct && chan_q == c[HFH_CH_W-1:0])) begin
            drain[c] <= 1'b1;
          end
          if (grant_hold && chan_q == c[HFH_CH_W-1:0]) begin
            wait_q[c] <= 1'b1;
          end else if (arb_wake[c]) begin
            wait_q[c] <= 1'b0;
          end
        end
      end
    end
  end

endmodule
