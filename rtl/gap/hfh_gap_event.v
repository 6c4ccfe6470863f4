// Range event pipeline of the gap unit, with the closes still in flight.

module hfh_gap_event (
    clk,
    rst_n,
    clear,
    rng_valid,
    rng_kind,
    rng_channel,
    rng_slot,
    rng_first,
    rng_end,
    now,
    csr_chan_prof,
    csr_prof,
    csr_skew_window,
    csr_hold_timeout,
    event_state_e3,
    event_valid_e3,
    event_index_e3,
    event_first_e3,
    event_count_e3,
    event_skew_due_e3,
    event_hold_due_e3,
    event_open_e3,
    event_close_e3,
    event_real_e3,
    event_bounds_e3,
    event_moves_e3,
    req_index,
    rel_index,
    req_closing,
    rel_closing
);

  `include "hfh_defs.vh"
  `include "hfh_regs.vh"
  `include "hfh_gap_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire clear;

  input wire rng_valid;
  input wire [HFH_RNG_W-1:0] rng_kind;
  input wire [HFH_CH_W-1:0] rng_channel;
  input wire [HFH_SEG_W-1:0] rng_slot;
  input wire [HFH_SEQ_W-1:0] rng_first;
  input wire [HFH_SEQ_W-1:0] rng_end;
  input wire [HFH_GAP_TIME_W-1:0] now;

  input wire [HFH_CHANNELS*HFH_PROF_IDX_W-1:0] csr_chan_prof;
  input wire [HFH_PROFILES*HFH_PROF_W-1:0] csr_prof;
  input wire [HFH_SKEW_WINDOW_W-1:0] csr_skew_window;
  input wire [HFH_HOLD_TIMEOUT_W-1:0] csr_hold_timeout;

  input wire [HFH_GAP_ST_W-1:0] event_state_e3;  // slot state of event_index_e3
  output reg event_valid_e3;
  output reg [HFH_GAP_IDX_W-1:0] event_index_e3;
  output reg [HFH_SEQ_W-1:0] event_first_e3;
  output reg [HFH_CNT_W-1:0] event_count_e3;
  output reg [HFH_GAP_TIME_W-1:0] event_skew_due_e3;
  output reg [HFH_GAP_TIME_W-1:0] event_hold_due_e3;
  output wire event_open_e3;
  output wire event_close_e3;
  output wire event_real_e3;  // a tentative slot becomes real
  output wire event_bounds_e3;  // write the bounds RAM
  output wire event_moves_e3;  // the slot state changes

  input wire [HFH_GAP_IDX_W-1:0] req_index;
  input wire [HFH_GAP_IDX_W-1:0] rel_index;
  output wire req_closing;
  output wire rel_closing;

  // EVENT PIPELINE
  // Stage 1 registers the event, stage 2 forms the span and the deadlines, and
  // stage 3 writes the RAMs and the slot state.
  reg                     event_valid_e1;
  reg [    HFH_RNG_W-1:0] event_kind_e1;
  reg [HFH_GAP_IDX_W-1:0] event_index_e1;
  reg [    HFH_SEQ_W-1:0] event_first_e1;
  reg [    HFH_SEQ_W-1:0] event_end_e1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_valid_e1 <= 1'b0;
      event_kind_e1  <= {HFH_RNG_W{1'b0}};
      event_index_e1 <= {HFH_GAP_IDX_W{1'b0}};
      event_first_e1 <= {HFH_SEQ_W{1'b0}};
      event_end_e1   <= {HFH_SEQ_W{1'b0}};
    end else begin
      event_valid_e1 <= rng_valid & ~clear;
      event_kind_e1  <= rng_kind;
      event_index_e1 <= {rng_channel, rng_slot};
      event_first_e1 <= rng_first;
      event_end_e1   <= rng_end;
    end
  end

  wire [HFH_CH_W-1:0] event_channel_e1 = event_index_e1[HFH_GAP_IDX_W-1:HFH_SEG_W];
  wire [HFH_PROF_IDX_W-1:0] event_profile_e1 =
      csr_chan_prof[event_channel_e1*HFH_PROF_IDX_W+:HFH_PROF_IDX_W];
  wire [3:0] event_seq_width_e1 = csr_prof[event_profile_e1*HFH_PROF_W+HFH_PF_SEQ_W+:4];

  reg event_valid_e2;
  reg [HFH_RNG_W-1:0] event_kind_e2;
  reg [HFH_GAP_IDX_W-1:0] event_index_e2;
  reg [HFH_SEQ_W-1:0] event_first_e2;
  reg [HFH_SEQ_W-1:0] event_span_e2;
  reg [3:0] event_seq_width_e2;
  reg [HFH_GAP_TIME_W-1:0] event_skew_due_e2;
  reg [HFH_GAP_TIME_W-1:0] event_hold_due_e2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_valid_e2     <= 1'b0;
      event_kind_e2      <= {HFH_RNG_W{1'b0}};
      event_index_e2     <= {HFH_GAP_IDX_W{1'b0}};
      event_first_e2     <= {HFH_SEQ_W{1'b0}};
      event_span_e2      <= {HFH_SEQ_W{1'b0}};
      event_seq_width_e2 <= 4'd0;
      event_skew_due_e2  <= {HFH_GAP_TIME_W{1'b0}};
      event_hold_due_e2  <= {HFH_GAP_TIME_W{1'b0}};
    end else begin
      event_valid_e2     <= event_valid_e1 & ~clear;
      event_kind_e2      <= event_kind_e1;
      event_index_e2     <= event_index_e1;
      event_first_e2     <= event_first_e1;
      event_span_e2      <= event_end_e1 - event_first_e1;
      event_seq_width_e2 <= event_seq_width_e1;
      event_skew_due_e2  <= now + {{HFH_GAP_TIME_W - HFH_SKEW_WINDOW_W{1'b0}}, csr_skew_window};
      event_hold_due_e2  <= now + {{HFH_GAP_TIME_W - HFH_HOLD_TIMEOUT_W{1'b0}}, csr_hold_timeout};
    end
  end

  // Span at the profile's sequence width, cut to 65,535 messages
  reg [HFH_SEQ_W-1:0] span_mask_e2;
  reg [HFH_SEQ_W-1:0] span_e2;
  reg [HFH_CNT_W-1:0] count_e2;

  always @* begin
    if ((event_seq_width_e2 == 4'd0) || (event_seq_width_e2 >= 4'd8)) begin
      span_mask_e2 = {HFH_SEQ_W{1'b1}};
    end else begin
      span_mask_e2 = ~({HFH_SEQ_W{1'b1}} << {event_seq_width_e2[2:0], 3'b000});
    end
    span_e2  = event_span_e2 & span_mask_e2;
    count_e2 = (|span_e2[HFH_SEQ_W-1:HFH_CNT_W]) ? {HFH_CNT_W{1'b1}} : span_e2[HFH_CNT_W-1:0];
  end

  reg [HFH_RNG_W-1:0] event_kind_e3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_valid_e3    <= 1'b0;
      event_kind_e3     <= {HFH_RNG_W{1'b0}};
      event_index_e3    <= {HFH_GAP_IDX_W{1'b0}};
      event_first_e3    <= {HFH_SEQ_W{1'b0}};
      event_count_e3    <= {HFH_CNT_W{1'b0}};
      event_skew_due_e3 <= {HFH_GAP_TIME_W{1'b0}};
      event_hold_due_e3 <= {HFH_GAP_TIME_W{1'b0}};
    end else begin
      event_valid_e3    <= event_valid_e2 & ~clear;
      event_kind_e3     <= event_kind_e2;
      event_index_e3    <= event_index_e2;
      event_first_e3    <= event_first_e2;
      event_count_e3    <= count_e2;
      event_skew_due_e3 <= event_skew_due_e2;
      event_hold_due_e3 <= event_hold_due_e2;
    end
  end

  // EFFECT ON THE SLOT
  assign event_open_e3 = event_valid_e3 && (event_kind_e3 == HFH_RNG_OPEN);
  assign event_close_e3 = event_valid_e3 && (event_kind_e3 == HFH_RNG_CLOSE);
  assign event_real_e3 = event_valid_e3 && (event_kind_e3 == HFH_RNG_REAL) &&
      (event_state_e3 == HFH_GAP_ST_OPEN);
  assign event_bounds_e3 = event_valid_e3 && (event_kind_e3 != HFH_RNG_CLOSE) &&
      (event_open_e3 || (event_state_e3 != HFH_GAP_ST_FREE));
  assign event_moves_e3 = event_open_e3 | event_close_e3 | event_real_e3;

  // CLOSES IN FLIGHT
  // A close reaches the slot state at the end of its third stage, so the ports also
  // look at the closes still in the event pipeline and never offer a closed range.
  function automatic closing;
    input [HFH_GAP_IDX_W-1:0] index;
    begin
      closing = (rng_valid && (rng_kind == HFH_RNG_CLOSE) && ({rng_channel, rng_slot} == index)) ||
          (event_valid_e1 && (event_kind_e1 == HFH_RNG_CLOSE) && (event_index_e1 == index)) ||
          (event_valid_e2 && (event_kind_e2 == HFH_RNG_CLOSE) && (event_index_e2 == index)) ||
          (event_close_e3 && (event_index_e3 == index));
    end
  endfunction

  assign req_closing = closing(req_index);
  assign rel_closing = closing(rel_index);

endmodule
