// Deadline RAMs and the slot scan that decides each range's next step.

module hfh_gap_scan (
    clk,
    rst_n,
    clear,
    now,
    event_real_e3,
    event_moves_e3,
    event_index_e3,
    event_skew_due_e3,
    event_hold_due_e3,
    req_done,
    req_index,
    state_q,
    req_pending_q,
    fec_failed,
    fail_mark_q,
    fec_busy,
    csr_chan_fec,
    csr_fec_wait,
    csr_gap_timeout,
    csr_retry_limit,
    csr_req_retry,
    scan_index_s2,
    scan_live_s2,
    scan_release_s2,
    decide_state_s2,
    decide_next_s2,
    decide_request_s2,
    decide_retry_s2
);

  `include "hfh_defs.vh"
  `include "hfh_regs.vh"
  `include "hfh_gap_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire [HFH_GAP_TIME_W-1:0] now;

  input wire event_real_e3;
  input wire event_moves_e3;
  input wire [HFH_GAP_IDX_W-1:0] event_index_e3;
  input wire [HFH_GAP_TIME_W-1:0] event_skew_due_e3;
  input wire [HFH_GAP_TIME_W-1:0] event_hold_due_e3;
  input wire req_done;
  input wire [HFH_GAP_IDX_W-1:0] req_index;

  input wire [HFH_GAP_RANGES*HFH_GAP_ST_W-1:0] state_q;
  input wire [HFH_GAP_RANGES-1:0] req_pending_q;
  input wire [HFH_CHANNELS-1:0] fec_failed;  // a FEC failure report is in effect
  input wire [HFH_GAP_RANGES-1:0] fail_mark_q;  // a report came while the range was real
  input wire [HFH_CHANNELS-1:0] fec_busy;
  input wire [HFH_CHANNELS-1:0] csr_chan_fec;
  input wire [HFH_FEC_WAIT_W-1:0] csr_fec_wait;
  input wire [HFH_GAP_TIMEOUT_W-1:0] csr_gap_timeout;
  input wire [HFH_RETRY_LIMIT_W-1:0] csr_retry_limit;
  input wire [HFH_REQ_RETRY_W-1:0] csr_req_retry;

  output reg [HFH_GAP_IDX_W-1:0] scan_index_s2;
  output wire scan_live_s2;
  output wire scan_release_s2;
  output reg decide_state_s2;  // the slot takes decide_next_s2
  output reg [HFH_GAP_ST_W-1:0] decide_next_s2;
  output reg decide_request_s2;
  output reg decide_retry_s2;

  // A deadline has passed when the cycle counter is at or beyond it, modulo 2^26.
  function automatic expired;
    input [HFH_GAP_TIME_W-1:0] cycle;
    input [HFH_GAP_TIME_W-1:0] deadline;
    reg [HFH_GAP_TIME_W-1:0] distance;
    begin
      distance = cycle - deadline;
      expired  = ~distance[HFH_GAP_TIME_W-1];
    end
  endfunction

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
  reg [HFH_GAP_IDX_W-1:0] scan_q;  // slot read in scan stage 0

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
      .wdata(now + {{HFH_GAP_TIME_W - HFH_REQ_RETRY_W{1'b0}}, csr_req_retry}),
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
      hold_expired_s2  <= expired(now, hold_due_s1);
      skew_expired_s2  <= expired(now, skew_due_s1);
      phase_expired_s2 <= expired(now, phase_due_s1);
      gap_expired_s2   <= expired(now, gap_due_s1);
      sent_expired_s2  <= expired(now, sent_rdata);
      gap_due_s2       <= gap_due_s1;
      tries_s2         <= tries_s1;
      fec_due_s2       <= now + {{HFH_GAP_TIME_W - HFH_FEC_WAIT_W{1'b0}}, csr_fec_wait};
      timeout_due_s2   <= now + {{HFH_GAP_TIME_W - HFH_GAP_TIMEOUT_W{1'b0}}, csr_gap_timeout};
    end
  end

  // DECISION
  wire [HFH_CH_W-1:0] scan_channel_s2 = scan_index_s2[HFH_GAP_IDX_W-1:HFH_SEG_W];
  wire [HFH_GAP_ST_W-1:0] scan_state_s2 = state_q[scan_index_s2*HFH_GAP_ST_W+:HFH_GAP_ST_W];
  wire scan_pending_s2 = req_pending_q[scan_index_s2];
  wire fec_failed_s2 = fec_failed[scan_channel_s2] || fail_mark_q[scan_index_s2];
  wire fec_wait_s2 = csr_chan_fec[scan_channel_s2] && fec_busy[scan_channel_s2] && !fec_failed_s2;
  wire limit_zero = (csr_retry_limit == {HFH_RETRY_LIMIT_W{1'b0}});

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

  assign scan_live_s2    = !scan_kill_s2 && !event_hits_s2;
  assign scan_release_s2 = scan_live_s2 && decide_state_s2 && is_released(decide_next_s2);

  assign timer_we        = scan_live_s2 && decide_timer_s2;
  assign timer_waddr     = scan_index_s2;
  assign timer_wdata     = {next_gap_due_s2, next_phase_due_s2, next_tries_s2};

endmodule
