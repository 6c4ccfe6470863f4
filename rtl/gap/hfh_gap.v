// Range timers and the wait, request or release policy for every range slot.

module hfh_gap (
    clk,
    rst_n,
    clear,
    rng_valid,
    rng_kind,
    rng_channel,
    rng_slot,
    rng_first,
    rng_end,
    rng_force_valid,
    rng_force_channel,
    fec_busy,
    fec_fail_valid,
    fec_fail_channel,
    gap_req_valid,
    gap_req_ready,
    gap_req_channel,
    gap_req_slot,
    gap_req_first,
    gap_req_count,
    gap_req_retry,
    gap_rel_valid,
    gap_rel_ready,
    gap_rel_channel,
    gap_rel_slot,
    gap_rel_reason,
    csr_chan_fec,
    csr_chan_prof,
    csr_prof,
    csr_skew_window,
    csr_fec_wait,
    csr_gap_timeout,
    csr_retry_limit,
    csr_req_retry,
    csr_hold_timeout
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
  input wire rng_force_valid;
  input wire [HFH_CH_W-1:0] rng_force_channel;

  input wire [HFH_CHANNELS-1:0] fec_busy;
  input wire fec_fail_valid;
  input wire [HFH_CH_W-1:0] fec_fail_channel;

  output wire gap_req_valid;
  input wire gap_req_ready;
  output wire [HFH_CH_W-1:0] gap_req_channel;
  output wire [HFH_SEG_W-1:0] gap_req_slot;
  output wire [HFH_SEQ_W-1:0] gap_req_first;
  output wire [HFH_CNT_W-1:0] gap_req_count;
  output wire gap_req_retry;

  output wire gap_rel_valid;
  input wire gap_rel_ready;
  output wire [HFH_CH_W-1:0] gap_rel_channel;
  output wire [HFH_SEG_W-1:0] gap_rel_slot;
  output reg [HFH_REL_W-1:0] gap_rel_reason;

  input wire [HFH_CHANNELS-1:0] csr_chan_fec;
  input wire [HFH_CHANNELS*HFH_PROF_IDX_W-1:0] csr_chan_prof;
  input wire [HFH_PROFILES*HFH_PROF_W-1:0] csr_prof;
  input wire [HFH_SKEW_WINDOW_W-1:0] csr_skew_window;
  input wire [HFH_FEC_WAIT_W-1:0] csr_fec_wait;
  input wire [HFH_GAP_TIMEOUT_W-1:0] csr_gap_timeout;
  input wire [HFH_RETRY_LIMIT_W-1:0] csr_retry_limit;
  input wire [HFH_REQ_RETRY_W-1:0] csr_req_retry;
  input wire [HFH_HOLD_TIMEOUT_W-1:0] csr_hold_timeout;

  // SLOT STATE HELPERS
  function automatic is_real;
    input [HFH_GAP_ST_W-1:0] state;
    begin
      is_real = (state != HFH_GAP_ST_FREE) && (state != HFH_GAP_ST_OPEN);
    end
  endfunction

  function automatic is_released;
    input [HFH_GAP_ST_W-1:0] state;
    begin
      is_released = (state == HFH_GAP_ST_REL_TIMEOUT) || (state == HFH_GAP_ST_REL_RETRIES) ||
          (state == HFH_GAP_ST_REL_OVERFLOW);
    end
  endfunction

  function automatic [HFH_REL_W-1:0] release_reason;
    input [HFH_GAP_ST_W-1:0] state;
    begin
      case (state)
        HFH_GAP_ST_REL_RETRIES:  release_reason = HFH_REL_RETRIES;
        HFH_GAP_ST_REL_OVERFLOW: release_reason = HFH_REL_OVERFLOW;
        default:                 release_reason = HFH_REL_TIMEOUT;
      endcase
    end
  endfunction

  // A deadline has passed when the cycle counter is at or beyond it, modulo 2^26.
  function automatic expired;
    input [HFH_GAP_TIME_W-1:0] now;
    input [HFH_GAP_TIME_W-1:0] deadline;
    reg [HFH_GAP_TIME_W-1:0] distance;
    begin
      distance = now - deadline;
      expired  = ~distance[HFH_GAP_TIME_W-1];
    end
  endfunction

  // CYCLE COUNTER
  reg [HFH_GAP_TIME_W-1:0] now_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q <= {HFH_GAP_TIME_W{1'b0}};
    end else begin
      now_q <= now_q + 1'b1;
    end
  end

  // SLOT STATE
  reg  [ HFH_GAP_RANGES*HFH_GAP_ST_W-1:0] state_q;
  reg  [              HFH_GAP_RANGES-1:0] req_pending_q;
  reg  [              HFH_GAP_RANGES-1:0] req_retry_q;
  reg  [              HFH_GAP_RANGES-1:0] rel_sent_q;
  reg  [HFH_CHANNELS*HFH_GAP_ORDER_W-1:0] older_q;  // [j*4+i]: slot j became real before slot i
  reg  [ HFH_CHANNELS*HFH_GAP_FAIL_W-1:0] fail_q;

  // Port slots and transfers, used by the scan and the slot state as well
  wire [               HFH_GAP_IDX_W-1:0] req_index;
  wire                                    req_done;
  wire [               HFH_GAP_IDX_W-1:0] rel_index;
  wire                                    rel_done;

  // EVENT PIPELINE
  // Stage 1 registers the event, stage 2 forms the span and the deadlines, and
  // stage 3 writes the RAMs and the slot state.
  reg                                     event_valid_e1;
  reg  [                   HFH_RNG_W-1:0] event_kind_e1;
  reg  [               HFH_GAP_IDX_W-1:0] event_index_e1;
  reg  [                   HFH_SEQ_W-1:0] event_first_e1;
  reg  [                   HFH_SEQ_W-1:0] event_end_e1;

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
      event_skew_due_e2  <= now_q + {{HFH_GAP_TIME_W - HFH_SKEW_WINDOW_W{1'b0}}, csr_skew_window};
      event_hold_due_e2  <= now_q + {{HFH_GAP_TIME_W - HFH_HOLD_TIMEOUT_W{1'b0}}, csr_hold_timeout};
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

  reg                      event_valid_e3;
  reg [     HFH_RNG_W-1:0] event_kind_e3;
  reg [ HFH_GAP_IDX_W-1:0] event_index_e3;
  reg [     HFH_SEQ_W-1:0] event_first_e3;
  reg [     HFH_CNT_W-1:0] event_count_e3;
  reg [HFH_GAP_TIME_W-1:0] event_skew_due_e3;
  reg [HFH_GAP_TIME_W-1:0] event_hold_due_e3;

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

  wire [HFH_GAP_ST_W-1:0] event_state_e3 = state_q[event_index_e3*HFH_GAP_ST_W+:HFH_GAP_ST_W];
  wire event_open_e3 = event_valid_e3 && (event_kind_e3 == HFH_RNG_OPEN);
  wire event_close_e3 = event_valid_e3 && (event_kind_e3 == HFH_RNG_CLOSE);
  wire event_real_e3 = event_valid_e3 && (event_kind_e3 == HFH_RNG_REAL) &&
      (event_state_e3 == HFH_GAP_ST_OPEN);
  wire event_bounds_e3 = event_valid_e3 && (event_kind_e3 != HFH_RNG_CLOSE) &&
      (event_open_e3 || (event_state_e3 != HFH_GAP_ST_FREE));
  wire event_moves_e3 = event_open_e3 | event_close_e3 | event_real_e3;

  // RANGE RAMS
  // Deadlines started by events and deadlines started by the scan sit in separate
  // RAMs, so each RAM has a single writer. The bounds RAM is in the port module. A
  // scan read is skipped when the same slot is written, because the macro's read
  // data is undefined then, and the scan cancels that decision anyway.
  wire [HFH_GAP_EVENT_W-1:0] due_rdata;
  wire timer_we;
  wire [HFH_GAP_IDX_W-1:0] timer_waddr;
  wire [HFH_GAP_TIMER_W-1:0] timer_wdata;
  wire [HFH_GAP_TIMER_W-1:0] timer_rdata;
  reg [HFH_GAP_IDX_W-1:0] scan_q;

  hfh_ram_1r1w #(
      .WIDTH(HFH_GAP_EVENT_W),
      .DEPTH(HFH_GAP_RANGES)
  ) u_event_due (
      .clk  (clk),
      .we   (event_real_e3),
      .waddr(event_index_e3),
      .wdata({event_hold_due_e3, event_skew_due_e3}),
      .re   (!(event_real_e3 && (event_index_e3 == scan_q))),
      .raddr(scan_q),
      .rdata(due_rdata)
  );

  hfh_ram_1r1w #(
      .WIDTH(HFH_GAP_TIMER_W),
      .DEPTH(HFH_GAP_RANGES)
  ) u_timer (
      .clk  (clk),
      .we   (timer_we),
      .waddr(timer_waddr),
      .wdata(timer_wdata),
      .re   (1'b1),
      .raddr(scan_q),
      .rdata(timer_rdata)
  );

  // The retry deadline is written when the request transfers on gap_req, so a
  // request that waited at the port still gets the whole REQ_RETRY.
  wire [HFH_GAP_TIME_W-1:0] sent_rdata;

  hfh_ram_1r1w #(
      .WIDTH(HFH_GAP_TIME_W),
      .DEPTH(HFH_GAP_RANGES)
  ) u_sent_due (
      .clk  (clk),
      .we   (req_done),
      .waddr(req_index),
      .wdata(now_q + {{HFH_GAP_TIME_W - HFH_REQ_RETRY_W{1'b0}}, csr_req_retry}),
      .re   (!(req_done && (req_index == scan_q))),
      .raddr(scan_q),
      .rdata(sent_rdata)
  );

  // SCAN PIPELINE
  // Stage 0 reads the deadlines of one slot, stage 1 compares them with the cycle
  // counter, stage 2 decides. A state-changing event or a request transfer of the
  // slot while it is in the pipeline cancels the decision, because its deadlines
  // may be out of date.
  reg scan_kill_s1;
  reg [HFH_GAP_IDX_W-1:0] scan_index_s1;
  reg scan_kill_s2;
  reg [HFH_GAP_IDX_W-1:0] scan_index_s2;
  reg hold_expired_s2;
  reg skew_expired_s2;
  reg phase_expired_s2;
  reg gap_expired_s2;
  reg sent_expired_s2;
  reg [HFH_GAP_TIME_W-1:0] gap_due_s2;
  reg [HFH_GAP_TRIES_W-1:0] tries_s2;
  reg [HFH_GAP_TIME_W-1:0] fec_due_s2;
  reg [HFH_GAP_TIME_W-1:0] timeout_due_s2;

  wire event_hits_scan = (event_moves_e3 && (event_index_e3 == scan_q)) ||
      (req_done && (req_index == scan_q));
  wire event_hits_s1 = (event_moves_e3 && (event_index_e3 == scan_index_s1)) ||
      (req_done && (req_index == scan_index_s1));
  wire event_hits_s2 = (event_moves_e3 && (event_index_e3 == scan_index_s2)) ||
      (req_done && (req_index == scan_index_s2));

  wire [HFH_GAP_TIME_W-1:0] skew_due_s1 = due_rdata[HFH_GAP_TIME_W-1:0];
  wire [HFH_GAP_TIME_W-1:0] hold_due_s1 = due_rdata[HFH_GAP_EVENT_W-1:HFH_GAP_TIME_W];
  wire [HFH_GAP_TRIES_W-1:0] tries_s1 = timer_rdata[HFH_GAP_TRIES_W-1:0];
  wire [HFH_GAP_TIME_W-1:0] phase_due_s1 = timer_rdata[HFH_GAP_TRIES_W+:HFH_GAP_TIME_W];
  wire [HFH_GAP_TIME_W-1:0] gap_due_s1 = timer_rdata[HFH_GAP_TRIES_W+HFH_GAP_TIME_W+:HFH_GAP_TIME_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_q           <= {HFH_GAP_IDX_W{1'b0}};
      scan_kill_s1     <= 1'b1;
      scan_index_s1    <= {HFH_GAP_IDX_W{1'b0}};
      scan_kill_s2     <= 1'b1;
      scan_index_s2    <= {HFH_GAP_IDX_W{1'b0}};
      hold_expired_s2  <= 1'b0;
      skew_expired_s2  <= 1'b0;
      phase_expired_s2 <= 1'b0;
      gap_expired_s2   <= 1'b0;
      sent_expired_s2  <= 1'b0;
      gap_due_s2       <= {HFH_GAP_TIME_W{1'b0}};
      tries_s2         <= {HFH_GAP_TRIES_W{1'b0}};
      fec_due_s2       <= {HFH_GAP_TIME_W{1'b0}};
      timeout_due_s2   <= {HFH_GAP_TIME_W{1'b0}};
    end else begin
      scan_q           <= scan_q + 1'b1;

      scan_kill_s1     <= event_hits_scan | clear;
      scan_index_s1    <= scan_q;

      scan_kill_s2     <= scan_kill_s1 | event_hits_s1 | clear;
      scan_index_s2    <= scan_index_s1;
      hold_expired_s2  <= expired(now_q, hold_due_s1);
      skew_expired_s2  <= expired(now_q, skew_due_s1);
      phase_expired_s2 <= expired(now_q, phase_due_s1);
      gap_expired_s2   <= expired(now_q, gap_due_s1);
      sent_expired_s2  <= expired(now_q, sent_rdata);
      gap_due_s2       <= gap_due_s1;
      tries_s2         <= tries_s1;
      fec_due_s2       <= now_q + {{HFH_GAP_TIME_W - HFH_FEC_WAIT_W{1'b0}}, csr_fec_wait};
      timeout_due_s2   <= now_q + {{HFH_GAP_TIME_W - HFH_GAP_TIMEOUT_W{1'b0}}, csr_gap_timeout};
    end
  end

  // DECISION
  wire [HFH_CH_W-1:0] scan_channel_s2 = scan_index_s2[HFH_GAP_IDX_W-1:HFH_SEG_W];
  wire [HFH_SEG_W-1:0] scan_slot_s2 = scan_index_s2[HFH_SEG_W-1:0];
  wire [HFH_GAP_ST_W-1:0] scan_state_s2 = state_q[scan_index_s2*HFH_GAP_ST_W+:HFH_GAP_ST_W];
  wire scan_pending_s2 = req_pending_q[scan_index_s2];
  wire fec_failed_s2 = |fail_q[scan_channel_s2*HFH_GAP_FAIL_W+:HFH_GAP_FAIL_W];
  wire fec_wait_s2 = csr_chan_fec[scan_channel_s2] && fec_busy[scan_channel_s2] && !fec_failed_s2;
  wire scan_live_s2 = !scan_kill_s2 && !event_hits_s2;
  wire limit_zero = (csr_retry_limit == {HFH_RETRY_LIMIT_W{1'b0}});

  reg decide_state_s2;  // the slot takes decide_next_s2
  reg [HFH_GAP_ST_W-1:0] decide_next_s2;
  reg decide_request_s2;
  reg decide_retry_s2;
  reg decide_timer_s2;  // write the timer RAM
  reg [HFH_GAP_TIME_W-1:0] next_phase_due_s2;
  reg [HFH_GAP_TIME_W-1:0] next_gap_due_s2;
  reg [HFH_GAP_TRIES_W-1:0] next_tries_s2;

  always @* begin
    decide_state_s2   = 1'b0;
    decide_next_s2    = scan_state_s2;
    decide_request_s2 = 1'b0;
    decide_retry_s2   = 1'b0;
    decide_timer_s2   = 1'b0;
    next_phase_due_s2 = fec_due_s2;
    next_gap_due_s2   = gap_due_s2;
    next_tries_s2     = tries_s2;

    case (scan_state_s2)
      // A range is never released before its declaration except by a force, so the
      // hold timeout waits for the skew window.
      HFH_GAP_ST_SKEW: begin
        if (skew_expired_s2) begin
          decide_state_s2 = 1'b1;
          decide_timer_s2 = 1'b1;
          next_gap_due_s2 = timeout_due_s2;
          next_tries_s2   = {HFH_GAP_TRIES_W{1'b0}};
          if (hold_expired_s2) begin
            decide_next_s2 = HFH_GAP_ST_REL_TIMEOUT;
          end else if (fec_wait_s2) begin
            decide_next_s2    = HFH_GAP_ST_FEC;
            next_phase_due_s2 = fec_due_s2;
          end else if (limit_zero) begin
            decide_next_s2 = HFH_GAP_ST_REL_RETRIES;
          end else begin
            decide_next_s2    = HFH_GAP_ST_REQ;
            decide_request_s2 = 1'b1;
            next_tries_s2     = {{HFH_GAP_TRIES_W - 1{1'b0}}, 1'b1};
          end
        end
      end

      HFH_GAP_ST_FEC: begin
        if (hold_expired_s2 || gap_expired_s2) begin
          decide_state_s2 = 1'b1;
          decide_next_s2  = HFH_GAP_ST_REL_TIMEOUT;
        end else if (phase_expired_s2 || fec_failed_s2) begin
          decide_state_s2 = 1'b1;
          if (limit_zero) begin
            decide_next_s2 = HFH_GAP_ST_REL_RETRIES;
          end else begin
            decide_next_s2    = HFH_GAP_ST_REQ;
            decide_request_s2 = 1'b1;
            decide_timer_s2   = 1'b1;
            next_tries_s2     = {{HFH_GAP_TRIES_W - 1{1'b0}}, 1'b1};
          end
        end
      end

      HFH_GAP_ST_REQ: begin
        if (hold_expired_s2 || gap_expired_s2) begin
          decide_state_s2 = 1'b1;
          decide_next_s2  = HFH_GAP_ST_REL_TIMEOUT;
        end else if (scan_pending_s2) begin
          decide_timer_s2 = 1'b0;
        end else if (sent_expired_s2 && ({1'b0, tries_s2} >= {1'b0, csr_retry_limit})) begin
          decide_state_s2 = 1'b1;
          decide_next_s2  = HFH_GAP_ST_REL_RETRIES;
        end else if (sent_expired_s2) begin
          decide_request_s2 = 1'b1;
          decide_retry_s2   = 1'b1;
          decide_timer_s2   = 1'b1;
          next_tries_s2     = tries_s2 + 1'b1;
        end
      end

      default: ;
    endcase
  end

  wire scan_act_s2 = scan_live_s2 && decide_state_s2;
  wire scan_release_s2 = scan_act_s2 && is_released(decide_next_s2);

  assign timer_we    = scan_live_s2 && decide_timer_s2;
  assign timer_waddr = scan_index_s2;
  assign timer_wdata = {next_gap_due_s2, next_phase_due_s2, next_tries_s2};

  // FORCED RELEASE
  // A force runs through three stages like an event, so it meets the event of its own
  // cycle in stage 3 and sees that event's effect on the slot state and age order. The
  // oldest real slot of the channel is the one no other real slot is older than.
  reg                force_valid_f1;
  reg [HFH_CH_W-1:0] force_channel_f1;
  reg                force_valid_f2;
  reg [HFH_CH_W-1:0] force_channel_f2;
  reg                force_valid_f3;
  reg [HFH_CH_W-1:0] force_channel_f3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      force_valid_f1   <= 1'b0;
      force_channel_f1 <= {HFH_CH_W{1'b0}};
      force_valid_f2   <= 1'b0;
      force_channel_f2 <= {HFH_CH_W{1'b0}};
      force_valid_f3   <= 1'b0;
      force_channel_f3 <= {HFH_CH_W{1'b0}};
    end else begin
      force_valid_f1   <= rng_force_valid & ~clear;
      force_channel_f1 <= rng_force_channel;
      force_valid_f2   <= force_valid_f1 & ~clear;
      force_channel_f2 <= force_channel_f1;
      force_valid_f3   <= force_valid_f2 & ~clear;
      force_channel_f3 <= force_channel_f2;
    end
  end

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

  wire [HFH_GAP_IDX_W-1:0] force_index_f3 = {force_channel_f3, force_slot};
  wire force_act_f3 = force_valid_f3 && force_found && !force_released[force_slot];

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

  // PORTS
  reg     [HFH_GAP_RANGES-1:0] rel_wait;
  integer                      ri;
  wire                         req_closing = closing(req_index);
  wire                         rel_closing = closing(rel_index);

  always @* begin
    for (ri = 0; ri < HFH_GAP_RANGES; ri = ri + 1) begin
      rel_wait[ri] = is_released(state_q[ri*HFH_GAP_ST_W+:HFH_GAP_ST_W]) && !rel_sent_q[ri];
    end
  end

  hfh_gap_port u_port (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (clear),
      .bounds_we      (event_bounds_e3),
      .bounds_waddr   (event_index_e3),
      .bounds_wdata   ({event_first_e3, event_count_e3}),
      .req_pending    (req_pending_q),
      .req_retry      (req_retry_q),
      .req_closing    (req_closing),
      .rel_wait       (rel_wait),
      .rel_closing    (rel_closing),
      .gap_req_valid  (gap_req_valid),
      .gap_req_ready  (gap_req_ready),
      .gap_req_channel(gap_req_channel),
      .gap_req_slot   (gap_req_slot),
      .gap_req_first  (gap_req_first),
      .gap_req_count  (gap_req_count),
      .gap_req_retry  (gap_req_retry),
      .gap_rel_valid  (gap_rel_valid),
      .gap_rel_ready  (gap_rel_ready),
      .gap_rel_channel(gap_rel_channel),
      .gap_rel_slot   (gap_rel_slot),
      .req_index      (req_index),
      .req_done       (req_done),
      .rel_index      (rel_index),
      .rel_done       (rel_done)
  );

  always @* begin
    gap_rel_reason = release_reason(state_q[rel_index*HFH_GAP_ST_W+:HFH_GAP_ST_W]);
  end

  // REQUEST DECISIONS
  // Cycle in which the scan sets a slot's pending request, at the declaration or later.
  // The request latency is measured from here, so the names are kept for testbench probes.
  wire gap_req_decide_valid = scan_live_s2 && decide_request_s2 && !clear &&
      !(force_act_f3 && (force_index_f3 == scan_index_s2));
  wire [HFH_CH_W-1:0] gap_req_decide_channel = scan_channel_s2;
  wire [HFH_SEG_W-1:0] gap_req_decide_slot = scan_slot_s2;
  wire gap_req_decide_retry = decide_retry_s2;

  // SLOT STATE UPDATE
  // Priority: event, then forced release, then the scan.
  genvar gi;
  generate
    for (gi = 0; gi < HFH_GAP_RANGES; gi = gi + 1) begin : g_slot
      wire event_here = event_valid_e3 && (event_index_e3 == gi);
      wire force_here = force_act_f3 && (force_index_f3 == gi);
      wire scan_here = scan_live_s2 && (scan_index_s2 == gi);
      wire sent_here = req_done && (req_index == gi);
      wire decide_here = gap_req_decide_valid &&
          ({gap_req_decide_channel, gap_req_decide_slot} == gi);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          state_q[gi*HFH_GAP_ST_W+:HFH_GAP_ST_W] <= HFH_GAP_ST_FREE;
          req_pending_q[gi]                      <= 1'b0;
          req_retry_q[gi]                        <= 1'b0;
          rel_sent_q[gi]                         <= 1'b0;
        end else if (clear || (event_here && (event_open_e3 || event_close_e3))) begin
          state_q[gi*HFH_GAP_ST_W+:HFH_GAP_ST_W] <= (event_open_e3 && !clear) ? HFH_GAP_ST_OPEN : HFH_GAP_ST_FREE;
          req_pending_q[gi] <= 1'b0;
          req_retry_q[gi] <= 1'b0;
          rel_sent_q[gi] <= 1'b0;
        end else if (event_here && event_real_e3 && !force_here) begin
          state_q[gi*HFH_GAP_ST_W+:HFH_GAP_ST_W] <= HFH_GAP_ST_SKEW;
        end else if (force_here || (scan_here && scan_release_s2)) begin
          state_q[gi*HFH_GAP_ST_W+:HFH_GAP_ST_W] <= force_here ? HFH_GAP_ST_REL_OVERFLOW : decide_next_s2;
          req_pending_q[gi] <= 1'b0;
          rel_sent_q[gi] <= 1'b0;
        end else begin
          if (scan_here && decide_state_s2) begin
            state_q[gi*HFH_GAP_ST_W+:HFH_GAP_ST_W] <= decide_next_s2;
          end
          if (decide_here) begin
            req_pending_q[gi] <= 1'b1;
            req_retry_q[gi]   <= gap_req_decide_retry;
          end else if (sent_here) begin
            req_pending_q[gi] <= 1'b0;
          end
          if (rel_done && (rel_index == gi)) begin
            rel_sent_q[gi] <= 1'b1;
          end
        end
      end
    end
  endgenerate

  // AGE ORDER
  // A slot that becomes real is younger than every other slot of its channel.
  generate
    for (gi = 0; gi < HFH_CHANNELS; gi = gi + 1) begin : g_order
      wire real_here = event_real_e3 && (event_index_e3[HFH_GAP_IDX_W-1:HFH_SEG_W] == gi);
      wire [HFH_SEG_W-1:0] real_slot = event_index_e3[HFH_SEG_W-1:0];
      integer oi;
      integer oj;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          older_q[gi*HFH_GAP_ORDER_W+:HFH_GAP_ORDER_W] <= {HFH_GAP_ORDER_W{1'b0}};
        end else if (clear) begin
          older_q[gi*HFH_GAP_ORDER_W+:HFH_GAP_ORDER_W] <= {HFH_GAP_ORDER_W{1'b0}};
        end else if (real_here) begin
          for (oi = 0; oi < HFH_SEGMENTS; oi = oi + 1) begin
            for (oj = 0; oj < HFH_SEGMENTS; oj = oj + 1) begin
              if (oi[HFH_SEG_W-1:0] == real_slot) begin
                older_q[gi*HFH_GAP_ORDER_W+oj*HFH_SEGMENTS+oi] <= (oj != oi);
              end else if (oj[HFH_SEG_W-1:0] == real_slot) begin
                older_q[gi*HFH_GAP_ORDER_W+oj*HFH_SEGMENTS+oi] <= 1'b0;
              end
            end
          end
        end
      end
    end
  endgenerate

  // FEC FAILURES
  // A report lasts until slot 3 of the channel has been scanned twice, so every
  // slot sees it in at least one full scan.
  generate
    for (gi = 0; gi < HFH_CHANNELS; gi = gi + 1) begin : g_fail
      wire scan_last_here = !scan_kill_s2 && (scan_channel_s2 == gi) &&
          (scan_slot_s2 == {HFH_SEG_W{1'b1}});

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          fail_q[gi*HFH_GAP_FAIL_W+:HFH_GAP_FAIL_W] <= {HFH_GAP_FAIL_W{1'b0}};
        end else if (clear) begin
          fail_q[gi*HFH_GAP_FAIL_W+:HFH_GAP_FAIL_W] <= {HFH_GAP_FAIL_W{1'b0}};
        end else if (fec_fail_valid && (fec_fail_channel == gi)) begin
          fail_q[gi*HFH_GAP_FAIL_W+:HFH_GAP_FAIL_W] <= HFH_GAP_FAIL_SCANS;
        end else if (scan_last_here && (|fail_q[gi*HFH_GAP_FAIL_W+:HFH_GAP_FAIL_W])) begin
          fail_q[gi*HFH_GAP_FAIL_W+:HFH_GAP_FAIL_W] <= fail_q[gi*HFH_GAP_FAIL_W+:HFH_GAP_FAIL_W] - 1'b1;
        end
      end
    end
  endgenerate

endmodule
