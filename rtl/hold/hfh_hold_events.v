// Hold range events: one range event per cycle, link writes after a merge, dropped packets.

module hfh_hold_events (
    clk,
    rst_n,
    clear,
    fire,
    in_channel,
    in_handle,
    in_failed,
    in_close,
    in_open,
    in_update,
    in_lower,
    in_first,
    in_force,
    in_keep,
    in_drop,
    in_lost,
    in_link,
    in_link_addr,
    in_link_data,
    in_more,
    in_more_addr,
    in_more_data,
    pending,
    link_we,
    link_addr,
    link_data,
    free_valid,
    free_ready,
    free_handle,
    rng_valid,
    rng_kind,
    rng_channel,
    rng_slot,
    rng_first,
    rng_end,
    rng_force_valid,
    rng_force_channel,
    rng_force_keep,
    overflow_event,
    lost_event
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hfh_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam H_W = HFH_HANDLE_W;
  localparam K = HFH_SEGMENTS;
  localparam K_W = HFH_SEG_W;

  input wire clk;
  input wire rst_n;
  input wire clear;

  // STAGE 3 OUTCOME
  input wire fire;
  input wire [HFH_CH_W-1:0] in_channel;
  input wire [H_W-1:0] in_handle;
  input wire in_failed;  // the store could not keep the packet
  input wire [K-1:0] in_close;
  input wire [K-1:0] in_open;
  input wire [K-1:0] in_update;
  input wire [K*HFH_SEQ_W-1:0] in_lower;
  input wire [K*HFH_SEQ_W-1:0] in_first;
  input wire in_force;
  input wire in_keep;  // the force is for a fifth segment
  input wire in_drop;
  input wire in_lost;  // the dropped packet counts HOLD_DROP
  input wire in_link;
  input wire [H_W-1:0] in_link_addr;
  input wire [H_W-1:0] in_link_data;
  input wire [K-2:0] in_more;  // link writes after the first, in order
  input wire [(K-1)*H_W-1:0] in_more_addr;
  input wire [(K-1)*H_W-1:0] in_more_data;
  output wire pending;  // events, link writes or a free still to go

  // OUTPUTS
  output reg link_we;
  output reg [H_W-1:0] link_addr;
  output reg [H_W-1:0] link_data;
  output wire free_valid;
  input wire free_ready;
  output wire [H_W-1:0] free_handle;
  output reg rng_valid;
  output reg [HFH_RNG_W-1:0] rng_kind;
  output reg [HFH_CH_W-1:0] rng_channel;
  output reg [K_W-1:0] rng_slot;
  output reg [HFH_SEQ_W-1:0] rng_first;
  output reg [HFH_SEQ_W-1:0] rng_end;
  output reg rng_force_valid;
  output reg [HFH_CH_W-1:0] rng_force_channel;
  output reg rng_force_keep;
  output reg overflow_event;
  output reg lost_event;

  // EVENT STATE
  reg em_busy_q;
  reg [HFH_CH_W-1:0] em_channel_q;
  reg [K-1:0] em_close_q;
  reg [K-1:0] em_open_q;
  reg [K-1:0] em_real_q;
  reg [K-1:0] em_update_q;
  reg [K*HFH_SEQ_W-1:0] em_lower_q;
  reg [K*HFH_SEQ_W-1:0] em_first_q;
  reg em_force_q;
  reg em_overflow_q;  // the forced release is for a packet the store could not keep
  reg em_keep_q;
  reg [K-2:0] link_more_q;  // link writes still to go, lowest first
  reg [(K-1)*H_W-1:0] link_more_addr_q;
  reg [(K-1)*H_W-1:0] link_more_data_q;
  reg drop_q;
  reg [H_W-1:0] drop_handle_q;

  assign free_valid = drop_q;
  assign free_handle = drop_handle_q;
  assign pending = em_busy_q || (|link_more_q) || drop_q;

  reg [K-1:0] em_pick;
  reg [K_W-1:0] em_slot;
  reg [HFH_RNG_W-1:0] em_kind;

  reg [K-1:0] rem_close;
  reg [K-1:0] rem_open;
  reg [K-1:0] rem_real;
  reg [K-1:0] rem_update;

  always @* begin : b_emit
    integer k;

    em_pick = {K{1'b0}};
    em_slot = {K_W{1'b0}};
    em_kind = HFH_RNG_CLOSE;
    for (k = K - 1; k >= 0; k = k - 1) begin
      if (em_close_q[k] || em_open_q[k] || em_real_q[k] || em_update_q[k]) begin
        em_pick = {K{1'b0}};
        em_pick[k] = 1'b1;
        em_slot = k[K_W-1:0];
      end
    end
    if (em_close_q[em_slot]) begin
      em_kind = HFH_RNG_CLOSE;
    end else if (em_open_q[em_slot]) begin
      em_kind = HFH_RNG_OPEN;
    end else if (em_real_q[em_slot]) begin
      em_kind = HFH_RNG_REAL;
    end else begin
      em_kind = HFH_RNG_UPDATE;
    end
    rem_close  = em_close_q & ~(em_pick &{K{em_kind == HFH_RNG_CLOSE}});
    rem_open   = em_open_q & ~(em_pick &{K{em_kind == HFH_RNG_OPEN}});
    rem_real   = em_real_q & ~(em_pick &{K{em_kind == HFH_RNG_REAL}});
    rem_update = em_update_q & ~(em_pick &{K{em_kind == HFH_RNG_UPDATE}});
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      em_busy_q <= 1'b0;
      em_close_q <= {K{1'b0}};
      em_open_q <= {K{1'b0}};
      em_real_q <= {K{1'b0}};
      em_update_q <= {K{1'b0}};
      em_force_q <= 1'b0;
      em_overflow_q <= 1'b0;
      em_keep_q <= 1'b0;
      link_more_q <= {(K - 1) {1'b0}};
      drop_q <= 1'b0;
      rng_valid <= 1'b0;
      rng_force_valid <= 1'b0;
      rng_force_keep <= 1'b0;
      overflow_event <= 1'b0;
      lost_event <= 1'b0;
    end else if (clear) begin
      em_busy_q <= 1'b0;
      em_close_q <= {K{1'b0}};
      em_open_q <= {K{1'b0}};
      em_real_q <= {K{1'b0}};
      em_update_q <= {K{1'b0}};
      em_force_q <= 1'b0;
      em_overflow_q <= 1'b0;
      em_keep_q <= 1'b0;
      link_more_q <= {(K - 1) {1'b0}};
      drop_q <= 1'b0;
      rng_valid <= 1'b0;
      rng_force_valid <= 1'b0;
      rng_force_keep <= 1'b0;
      overflow_event <= 1'b0;
      lost_event <= 1'b0;
    end else begin
      rng_valid <= 1'b0;
      rng_force_valid <= 1'b0;
      overflow_event <= 1'b0;
      lost_event <= fire && in_lost;
      if (em_busy_q) begin
        rng_valid   <= |em_pick;
        em_close_q  <= rem_close;
        em_open_q   <= rem_open;
        em_real_q   <= rem_real;
        em_update_q <= rem_update;
        // The force goes with the last event, so the gap unit sees a range that this
        // operation made real before it picks the oldest one.
        if (em_force_q && !(|(rem_close | rem_open | rem_real | rem_update))) begin
          rng_force_valid <= 1'b1;
          rng_force_keep <= em_keep_q;
          overflow_event <= em_overflow_q;
          em_force_q <= 1'b0;
        end
        em_busy_q <= |(rem_close | rem_open | rem_real | rem_update);
      end
      if (|link_more_q) begin
        link_more_q <= link_more_q >> 1;
      end
      if (drop_q && free_ready) begin
        drop_q <= 1'b0;
      end
      if (fire) begin
        em_busy_q <= |(in_close | in_open | in_update) || in_force;
        em_close_q <= in_close;
        em_open_q <= in_open;
        em_real_q <= in_open;
        em_update_q <= in_update;
        em_force_q <= in_force;
        em_overflow_q <= in_force && in_failed;
        em_keep_q <= in_keep;
        link_more_q <= in_more;
        drop_q <= in_drop;
      end
    end
  end

  always @(posedge clk) begin
    if (fire) begin
      em_channel_q <= in_channel;
      em_lower_q <= in_lower;
      em_first_q <= in_first;
      link_more_addr_q <= in_more_addr;
      link_more_data_q <= in_more_data;
      drop_handle_q <= in_handle;
      rng_force_channel <= in_channel;
    end else if (|link_more_q) begin
      link_more_addr_q <= link_more_addr_q >> H_W;
      link_more_data_q <= link_more_data_q >> H_W;
    end
    if (em_busy_q) begin
      rng_kind <= em_kind;
      rng_channel <= em_channel_q;
      rng_slot <= em_slot;
      rng_first <= em_lower_q[em_slot*HFH_SEQ_W+:HFH_SEQ_W];
      rng_end <= em_first_q[em_slot*HFH_SEQ_W+:HFH_SEQ_W];
    end
  end

  // LINK WRITES
  // The first joint of a merge is written with the update, the others one per cycle after.
  always @* begin
    link_we   = (fire && in_link) || link_more_q[0];
    link_addr = link_more_q[0] ? link_more_addr_q[0+:H_W] : in_link_addr;
    link_data = link_more_q[0] ? link_more_data_q[0+:H_W] : in_link_data;
  end

endmodule
