// Forced release of a channel's oldest real range.

module hfh_gap_force (
    clk,
    rst_n,
    clear,
    rng_force_valid,
    rng_force_channel,
    rng_force_keep,
    event_valid_e3,
    event_index_e3,
    event_open_e3,
    event_close_e3,
    event_real_e3,
    state_q,
    older_q,
    fail_mark_q,
    fec_failed,
    fec_busy,
    csr_chan_fec,
    force_act_f3,
    force_index_f3
);

  `include "hfh_defs.vh"
  `include "hfh_gap_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire clear;

  input wire rng_force_valid;
  input wire [HFH_CH_W-1:0] rng_force_channel;
  input wire rng_force_keep;

  input wire event_valid_e3;
  input wire [HFH_GAP_IDX_W-1:0] event_index_e3;
  input wire event_open_e3;
  input wire event_close_e3;
  input wire event_real_e3;

  input wire [HFH_GAP_RANGES*HFH_GAP_ST_W-1:0] state_q;
  input wire [HFH_CHANNELS*HFH_GAP_ORDER_W-1:0] older_q;
  input wire [HFH_GAP_RANGES-1:0] fail_mark_q;
  input wire [HFH_CHANNELS-1:0] fec_failed;
  input wire [HFH_CHANNELS-1:0] fec_busy;
  input wire [HFH_CHANNELS-1:0] csr_chan_fec;

  output wire force_act_f3;  // release the slot at force_index_f3
  output wire [HFH_GAP_IDX_W-1:0] force_index_f3;

  // FORCE PIPELINE
  // A force runs through three stages like an event, so it meets the event of its own
  // cycle in stage 3 and sees that event's effect on the slot state and age order. The
  // oldest real slot of the channel is the one no other real slot is older than.
  wire                force_valid_f3;
  wire [HFH_CH_W-1:0] force_channel_f3;
  wire                force_keep_f3;

  hfh_gap_delay #(
      .WIDTH(HFH_CH_W + 1)
  ) u_delay (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .in_valid    (rng_force_valid),
      .in_data     ({rng_force_keep, rng_force_channel}),
      .out_valid_f3(force_valid_f3),
      .out_data_f3 ({force_keep_f3, force_channel_f3})
  );

  // OLDEST REAL SLOT
  // Event of stage 3 on the forced channel
  wire                         force_meets_event = event_valid_e3 &&
      (event_index_e3[HFH_GAP_IDX_W-1:HFH_SEG_W] == force_channel_f3);
  wire [HFH_SEG_W-1:0] force_event_slot = event_index_e3[HFH_SEG_W-1:0];
  wire [HFH_GAP_ORDER_W-1:0] force_older =
      older_q[force_channel_f3*HFH_GAP_ORDER_W+:HFH_GAP_ORDER_W];
  wire [HFH_SEGMENTS*HFH_GAP_ST_W-1:0] force_states =
      state_q[force_channel_f3*HFH_SEGMENTS*HFH_GAP_ST_W+:HFH_SEGMENTS*HFH_GAP_ST_W];

  reg [HFH_SEGMENTS-1:0] force_real;
  reg [HFH_SEGMENTS-1:0] force_released;
  reg [HFH_SEGMENTS-1:0] force_becomes_real;
  reg [HFH_SEGMENTS-1:0] force_oldest;
  reg [HFH_SEG_W-1:0] force_slot;
  reg force_found;
  reg force_older_ji;
  integer fi;
  integer fj;

  always @* begin
    for (fi = 0; fi < HFH_SEGMENTS; fi = fi + 1) begin
      force_becomes_real[fi] = force_meets_event && event_real_e3 &&
          (force_event_slot == fi[HFH_SEG_W-1:0]);
      force_real[fi] = is_real(force_states[fi*HFH_GAP_ST_W+:HFH_GAP_ST_W]);
      force_released[fi] = is_released(force_states[fi*HFH_GAP_ST_W+:HFH_GAP_ST_W]);
      if (force_meets_event && (force_event_slot == fi[HFH_SEG_W-1:0]) &&
          (event_open_e3 || event_close_e3)) begin
        force_real[fi] = 1'b0;
      end
      if (force_becomes_real[fi]) begin
        force_real[fi] = 1'b1;
      end
    end
    for (fi = 0; fi < HFH_SEGMENTS; fi = fi + 1) begin
      force_oldest[fi] = force_real[fi];
      for (fj = 0; fj < HFH_SEGMENTS; fj = fj + 1) begin
        // A slot that becomes real in this cycle is the youngest of its channel.
        if (force_becomes_real[fi]) begin
          force_older_ji = 1'b1;
        end else if (force_becomes_real[fj]) begin
          force_older_ji = 1'b0;
        end else begin
          force_older_ji = force_older[fj*HFH_SEGMENTS+fi];
        end
        if ((fj != fi) && force_real[fj] && force_older_ji) begin
          force_oldest[fi] = 1'b0;
        end
      end
    end
    force_found = 1'b0;
    force_slot  = {HFH_SEG_W{1'b0}};
    for (fi = HFH_SEGMENTS - 1; fi >= 0; fi = fi - 1) begin
      if (force_oldest[fi]) begin
        force_found = 1'b1;
        force_slot  = fi[HFH_SEG_W-1:0];
      end
    end
  end

  // SPARED RANGES
  // A force for a parked hole spares an oldest range that waits for FEC, or will at its
  // declaration, because FEC of the block in flight may still fill it. It also spares one
  // that is requested or marked by an FEC failure, because its reply may still fill it.
  wire [HFH_GAP_ST_W-1:0] force_state = force_becomes_real[force_slot] ? HFH_GAP_ST_SKEW :
      force_states[force_slot*HFH_GAP_ST_W+:HFH_GAP_ST_W];
  wire force_marked = fail_mark_q[{force_channel_f3, force_slot}];
  wire force_fec_live = csr_chan_fec[force_channel_f3] && fec_busy[force_channel_f3] &&
      !fec_failed[force_channel_f3] && !force_marked;
  wire force_spare = force_keep_f3 && (force_state == HFH_GAP_ST_FEC ||
      force_state == HFH_GAP_ST_REQ || force_marked ||
      (force_state == HFH_GAP_ST_SKEW && force_fec_live));

  assign force_index_f3 = {force_channel_f3, force_slot};
  assign force_act_f3   = force_valid_f3 && force_found && !force_released[force_slot] &&
      !force_spare;

endmodule
