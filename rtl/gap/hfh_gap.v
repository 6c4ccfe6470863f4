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
    rng_force_keep,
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
  input wire rng_force_keep;  // a fifth range: spare a range that waits for FEC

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

  // RELEASE REASON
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
  reg  [              HFH_GAP_RANGES-1:0] fail_mark_q;  // a failure was reported while real
  wire [                HFH_CHANNELS-1:0] fec_failed;

  // Port slots and transfers, used by the scan and the slot state as well
  wire [               HFH_GAP_IDX_W-1:0] req_index;
  wire                                    req_done;
  wire [               HFH_GAP_IDX_W-1:0] rel_index;
  wire                                    rel_done;

  // EVENT PIPELINE
  wire                                    event_valid_e3;
  wire [               HFH_GAP_IDX_W-1:0] event_index_e3;
  wire [                   HFH_SEQ_W-1:0] event_first_e3;
  wire [                   HFH_CNT_W-1:0] event_count_e3;
  wire [              HFH_GAP_TIME_W-1:0] event_skew_due_e3;
  wire [              HFH_GAP_TIME_W-1:0] event_hold_due_e3;
  wire                                    event_open_e3;
  wire                                    event_close_e3;
  wire                                    event_real_e3;
  wire                                    event_bounds_e3;
  wire                                    event_moves_e3;
  wire                                    req_closing;
  wire                                    rel_closing;

  hfh_gap_event u_event (
      .clk              (clk),
      .rst_n            (rst_n),
      .clear            (clear),
      .rng_valid        (rng_valid),
      .rng_kind         (rng_kind),
      .rng_channel      (rng_channel),
      .rng_slot         (rng_slot),
      .rng_first        (rng_first),
      .rng_end          (rng_end),
      .now              (now_q),
      .csr_chan_prof    (csr_chan_prof),
      .csr_prof         (csr_prof),
      .csr_skew_window  (csr_skew_window),
      .csr_hold_timeout (csr_hold_timeout),
      .event_state_e3   (state_q[event_index_e3*HFH_GAP_ST_W+:HFH_GAP_ST_W]),
      .event_valid_e3   (event_valid_e3),
      .event_index_e3   (event_index_e3),
      .event_first_e3   (event_first_e3),
      .event_count_e3   (event_count_e3),
      .event_skew_due_e3(event_skew_due_e3),
      .event_hold_due_e3(event_hold_due_e3),
      .event_open_e3    (event_open_e3),
      .event_close_e3   (event_close_e3),
      .event_real_e3    (event_real_e3),
      .event_bounds_e3  (event_bounds_e3),
      .event_moves_e3   (event_moves_e3),
      .req_index        (req_index),
      .rel_index        (rel_index),
      .req_closing      (req_closing),
      .rel_closing      (rel_closing)
  );

  // SCAN
  wire [HFH_GAP_IDX_W-1:0] scan_index_s2;
  wire                     scan_live_s2;
  wire                     scan_release_s2;
  wire                     decide_state_s2;
  wire [ HFH_GAP_ST_W-1:0] decide_next_s2;
  wire                     decide_request_s2;
  wire                     decide_retry_s2;

  hfh_gap_scan u_scan (
      .clk              (clk),
      .rst_n            (rst_n),
      .clear            (clear),
      .now              (now_q),
      .event_real_e3    (event_real_e3),
      .event_moves_e3   (event_moves_e3),
      .event_index_e3   (event_index_e3),
      .event_skew_due_e3(event_skew_due_e3),
      .event_hold_due_e3(event_hold_due_e3),
      .req_done         (req_done),
      .req_index        (req_index),
      .state_q          (state_q),
      .req_pending_q    (req_pending_q),
      .fec_failed       (fec_failed),
      .fail_mark_q      (fail_mark_q),
      .fec_busy         (fec_busy),
      .csr_chan_fec     (csr_chan_fec),
      .csr_fec_wait     (csr_fec_wait),
      .csr_gap_timeout  (csr_gap_timeout),
      .csr_retry_limit  (csr_retry_limit),
      .csr_req_retry    (csr_req_retry),
      .scan_index_s2    (scan_index_s2),
      .scan_live_s2     (scan_live_s2),
      .scan_release_s2  (scan_release_s2),
      .decide_state_s2  (decide_state_s2),
      .decide_next_s2   (decide_next_s2),
      .decide_request_s2(decide_request_s2),
      .decide_retry_s2  (decide_retry_s2)
  );

  wire [HFH_CH_W-1:0] scan_channel_s2 = scan_index_s2[HFH_GAP_IDX_W-1:HFH_SEG_W];
  wire [HFH_SEG_W-1:0] scan_slot_s2 = scan_index_s2[HFH_SEG_W-1:0];

  // FORCED RELEASE
  wire force_act_f3;
  wire [HFH_GAP_IDX_W-1:0] force_index_f3;

  hfh_gap_force u_force (
      .clk              (clk),
      .rst_n            (rst_n),
      .clear            (clear),
      .rng_force_valid  (rng_force_valid),
      .rng_force_channel(rng_force_channel),
      .rng_force_keep   (rng_force_keep),
      .event_valid_e3   (event_valid_e3),
      .event_index_e3   (event_index_e3),
      .event_open_e3    (event_open_e3),
      .event_close_e3   (event_close_e3),
      .event_real_e3    (event_real_e3),
      .state_q          (state_q),
      .older_q          (older_q),
      .fail_mark_q      (fail_mark_q),
      .fec_failed       (fec_failed),
      .fec_busy         (fec_busy),
      .csr_chan_fec     (csr_chan_fec),
      .force_act_f3     (force_act_f3),
      .force_index_f3   (force_index_f3)
  );

  // PORTS
  reg     [HFH_GAP_RANGES-1:0] rel_wait;
  integer                      ri;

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
  // A report lasts until slot 3 of the channel has passed the decide stage twice, so
  // every slot sees it in at least one full scan. A cancelled decision of slot 3 still
  // counts, because it is cancelled only by an event or a transfer of slot 3 itself.
  generate
    for (gi = 0; gi < HFH_CHANNELS; gi = gi + 1) begin : g_fail
      wire scan_last_here = (scan_channel_s2 == gi) && (scan_slot_s2 == {HFH_SEG_W{1'b1}});

      assign fec_failed[gi] = |fail_q[gi*HFH_GAP_FAIL_W+:HFH_GAP_FAIL_W];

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

  // FAILURE MARKS
  // A report also marks every range of its channel that is real when it arrives, so a
  // range still in a long skew window skips FEC wait at its declaration. The report is
  // delayed three cycles like a force, so it sees every HFH_RNG_REAL given up to its cycle.
  wire                fail_valid_f3;
  wire [HFH_CH_W-1:0] fail_channel_f3;

  hfh_gap_delay #(
      .WIDTH(HFH_CH_W)
  ) u_fail_delay (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .in_valid    (fec_fail_valid),
      .in_data     (fec_fail_channel),
      .out_valid_f3(fail_valid_f3),
      .out_data_f3 (fail_channel_f3)
  );

  generate
    for (gi = 0; gi < HFH_GAP_RANGES; gi = gi + 1) begin : g_mark
      localparam [HFH_GAP_IDX_W-1:0] MARK_INDEX = gi;
      wire mark_event_here = event_valid_e3 && (event_index_e3 == gi);
      wire mark_fail_here = fail_valid_f3 &&
          (fail_channel_f3 == MARK_INDEX[HFH_GAP_IDX_W-1:HFH_SEG_W]);
      wire mark_real_here = is_real(
          state_q[gi*HFH_GAP_ST_W+:HFH_GAP_ST_W]
      ) || (mark_event_here && event_real_e3);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          fail_mark_q[gi] <= 1'b0;
        end else if (clear || (mark_event_here && (event_open_e3 || event_close_e3))) begin
          fail_mark_q[gi] <= 1'b0;
        end else if (mark_fail_here && mark_real_here) begin
          fail_mark_q[gi] <= 1'b1;
        end
      end
    end
  endgenerate

endmodule
