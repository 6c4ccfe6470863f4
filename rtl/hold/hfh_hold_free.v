// Hold frees and events: one handle free a cycle, forced releases and counter events.

module hfh_hold_free (
    clk,
    rst_n,
    clear,
    slot_free_valid,
    slot_free_ready,
    slot_free_handle,
    shadow_free_valid,
    shadow_free_ready,
    shadow_free_handle,
    done_valid,
    done_ready,
    done_divert,
    done_bad,
    done_handle,
    place_ready,
    offer_free_valid,
    offer_free_ready,
    offer_free_handle,
    chan_free_valid,
    chan_free_ready,
    chan_free_handle,
    session_free_valid,
    session_free_ready,
    session_free_handle,
    stale_free_valid,
    stale_free_ready,
    stale_free_handle,
    free_valid,
    free_ready,
    free_handle,
    offer_force_valid,
    offer_force_channel,
    chan_force_valid,
    chan_force_channel,
    chan_force_keep,
    chan_overflow,
    chan_lost,
    chan_released,
    rng_force_valid,
    rng_force_channel,
    rng_force_keep,
    hold_event,
    hold_drop_event,
    early_lost_valid,
    early_lost_handle,
    early_lost_channel,
    offer_lost_valid,
    offer_lost_handle,
    offer_lost_channel,
    offer_lost_wait,
    chan_lost_valid,
    chan_lost_handle,
    chan_lost_channel,
    chan_lost_wait,
    hold_shadow_lost_valid,
    hold_shadow_lost_handle,
    hold_shadow_lost_channel
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hfh_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam H_W = HFH_HANDLE_W;

  input wire clk;
  input wire rst_n;
  input wire clear;

  // FREE REQUESTS
  input wire slot_free_valid;
  output wire slot_free_ready;
  input wire [H_W-1:0] slot_free_handle;
  input wire shadow_free_valid;
  output wire shadow_free_ready;
  input wire [H_W-1:0] shadow_free_handle;
  input wire done_valid;  // a hold lane release finished
  output wire done_ready;
  input wire done_divert;
  input wire done_bad;
  input wire [H_W-1:0] done_handle;
  input wire place_ready;  // a diverted release is placed instead
  input wire offer_free_valid;
  output wire offer_free_ready;
  input wire [H_W-1:0] offer_free_handle;
  input wire chan_free_valid;
  output wire chan_free_ready;
  input wire [H_W-1:0] chan_free_handle;
  input wire session_free_valid;
  output wire session_free_ready;
  input wire [H_W-1:0] session_free_handle;
  input wire stale_free_valid;
  output wire stale_free_ready;
  input wire [H_W-1:0] stale_free_handle;

  // TO THE HANDLE LIST
  output wire free_valid;
  input wire free_ready;
  output wire [H_W-1:0] free_handle;

  // FORCED RELEASES AND EVENTS
  input wire offer_force_valid;
  input wire [HFH_CH_W-1:0] offer_force_channel;
  input wire chan_force_valid;
  input wire [HFH_CH_W-1:0] chan_force_channel;
  input wire chan_force_keep;
  input wire chan_overflow;
  input wire chan_lost;
  input wire chan_released;
  output wire rng_force_valid;
  output wire [HFH_CH_W-1:0] rng_force_channel;
  output wire rng_force_keep;
  output wire [HFH_FX_EV_N*HFH_EV_CNT_W-1:0] hold_event;
  output reg hold_drop_event;

  // SHADOWS THE STORE COULD NOT KEEP
  input wire early_lost_valid;  // at the store's failure report
  input wire [H_W-1:0] early_lost_handle;
  input wire [HFH_CH_W-1:0] early_lost_channel;
  input wire offer_lost_valid;
  input wire [H_W-1:0] offer_lost_handle;
  input wire [HFH_CH_W-1:0] offer_lost_channel;
  output wire offer_lost_wait;
  input wire chan_lost_valid;
  input wire [H_W-1:0] chan_lost_handle;
  input wire [HFH_CH_W-1:0] chan_lost_channel;
  output wire chan_lost_wait;
  output wire hold_shadow_lost_valid;
  output wire [H_W-1:0] hold_shadow_lost_handle;
  output wire [HFH_CH_W-1:0] hold_shadow_lost_channel;

  // FREES
  // One free per cycle: source registers first, because a register must settle before its
  // source's next packet, then shadows, finished releases, offers and placements.
  wire done_free = done_valid && !(done_divert && !done_bad);
  wire before_done = slot_free_valid || shadow_free_valid;

  assign free_valid = before_done || done_free || offer_free_valid || chan_free_valid ||
      session_free_valid || stale_free_valid;
  assign free_handle = slot_free_valid ? slot_free_handle :
      shadow_free_valid ? shadow_free_handle : done_free ? done_handle :
      offer_free_valid ? offer_free_handle : chan_free_valid ? chan_free_handle :
      session_free_valid ? session_free_handle : stale_free_handle;
  assign slot_free_ready = free_ready;
  assign shadow_free_ready = free_ready && !slot_free_valid;
  assign done_ready = done_free ? free_ready && !before_done : place_ready;
  assign offer_free_ready = free_ready && !before_done && !done_free;
  assign chan_free_ready = free_ready && !before_done && !done_free && !offer_free_valid;
  assign session_free_ready = chan_free_ready && !chan_free_valid;
  assign stale_free_ready = session_free_ready && !session_free_valid;

  // FORCED RELEASES AND EVENTS
  // A forced release from the offer engine waits while the channel pipeline forces one.
  reg force_wait_q;
  reg [HFH_CH_W-1:0] force_wait_channel_q;
  reg overflow_q;
  reg released_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      force_wait_q <= 1'b0;
      force_wait_channel_q <= {HFH_CH_W{1'b0}};
      overflow_q <= 1'b0;
      released_q <= 1'b0;
      hold_drop_event <= 1'b0;
    end else if (clear) begin
      force_wait_q <= 1'b0;
      overflow_q   <= 1'b0;
      released_q   <= 1'b0;
      hold_drop_event <= 1'b0;
    end else begin
      hold_drop_event <= chan_lost;
      if (offer_force_valid) begin
        force_wait_q <= 1'b1;
        force_wait_channel_q <= offer_force_channel;
      end else if (!chan_force_valid) begin
        force_wait_q <= 1'b0;
      end
      overflow_q <= chan_overflow || (force_wait_q && !chan_force_valid);
      released_q <= chan_released;
    end
  end

  assign rng_force_valid   = chan_force_valid || (force_wait_q && !chan_force_valid);
  assign rng_force_channel = chan_force_valid ? chan_force_channel : force_wait_channel_q;
  assign rng_force_keep    = chan_force_valid && chan_force_keep;

  reg [HFH_FX_EV_N*HFH_EV_CNT_W-1:0] event_d;

  always @* begin
    event_d = {(HFH_FX_EV_N * HFH_EV_CNT_W) {1'b0}};
    event_d[HFH_FX_EV_HOLD_OVERFLOW*HFH_EV_CNT_W+:HFH_EV_CNT_W] = {2'b00, overflow_q};
    event_d[HFH_FX_EV_RANGES_RELEASED*HFH_EV_CNT_W+:HFH_EV_CNT_W] = {2'b00, released_q};
  end

  assign hold_event = event_d;

  // SHADOW REPORTS
  // A report at the store's failure goes out in the next cycle, ahead of the offer
  // engine's, and a placement's waits for both. The offer engine and stage 3 each hold
  // their next report back while one of theirs waits, so one register each is enough.
  reg early_q;
  reg [H_W-1:0] early_handle_q;
  reg [HFH_CH_W-1:0] early_channel_q;
  reg offer_pend_q;
  reg [H_W-1:0] offer_handle_q;
  reg [HFH_CH_W-1:0] offer_channel_q;
  reg chan_pend_q;
  reg [H_W-1:0] chan_handle_q;
  reg [HFH_CH_W-1:0] chan_channel_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      early_q <= 1'b0;
      offer_pend_q <= 1'b0;
      chan_pend_q <= 1'b0;
    end else if (clear) begin
      early_q <= 1'b0;
      offer_pend_q <= 1'b0;
      chan_pend_q <= 1'b0;
    end else begin
      early_q <= early_lost_valid;
      offer_pend_q <= offer_lost_valid || (offer_pend_q && early_q);
      chan_pend_q <= chan_lost_valid || (chan_pend_q && (early_q || offer_pend_q));
    end
  end

  always @(posedge clk) begin
    if (early_lost_valid) begin
      early_handle_q  <= early_lost_handle;
      early_channel_q <= early_lost_channel;
    end
    if (offer_lost_valid) begin
      offer_handle_q  <= offer_lost_handle;
      offer_channel_q <= offer_lost_channel;
    end
    if (chan_lost_valid) begin
      chan_handle_q  <= chan_lost_handle;
      chan_channel_q <= chan_lost_channel;
    end
  end

  assign hold_shadow_lost_valid = early_q || offer_pend_q || chan_pend_q;
  assign hold_shadow_lost_handle = early_q ? early_handle_q :
      offer_pend_q ? offer_handle_q : chan_handle_q;
  assign hold_shadow_lost_channel = early_q ? early_channel_q :
      offer_pend_q ? offer_channel_q : chan_channel_q;
  assign offer_lost_wait = offer_pend_q;
  assign chan_lost_wait = chan_pend_q;

endmodule
