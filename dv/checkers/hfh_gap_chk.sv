// Range protocol, port and slot invariants of hfh_gap.

module hfh_gap_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         clear,
    input logic         rng_valid,
    input logic [  1:0] rng_kind,
    input logic [  5:0] rng_channel,
    input logic [  1:0] rng_slot,
    input logic         gap_req_valid,
    input logic         gap_req_ready,
    input logic [  5:0] gap_req_channel,
    input logic [  1:0] gap_req_slot,
    input logic [ 63:0] gap_req_first,
    input logic [ 15:0] gap_req_count,
    input logic         gap_req_retry,
    input logic         gap_rel_valid,
    input logic         gap_rel_ready,
    input logic [  5:0] gap_rel_channel,
    input logic [  1:0] gap_rel_slot,
    input logic [  1:0] gap_rel_reason,
    input logic [767:0] state_q,
    input logic [255:0] req_pending_q,
    input logic [255:0] rel_sent_q,
    input logic [255:0] fail_mark_q,
    input logic [ 15:0] csr_skew_window
);

  localparam logic [1:0] OPEN = 2'd0;
  localparam logic [1:0] REAL = 2'd1;
  localparam logic [1:0] UPDATE = 2'd2;
  localparam logic [1:0] CLOSE = 2'd3;
  localparam logic [2:0] ST_SKEW = 3'd2;
  localparam logic [2:0] ST_REQ = 3'd4;

  // SLOTS AS SEEN ON RNG
  logic [255:0] used_q;
  logic [255:0] real_q;
  logic [  7:0] rng_index;

  assign rng_index = {rng_channel, rng_slot};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_q <= '0;
      real_q <= '0;
    end else if (clear) begin
      used_q <= '0;
      real_q <= '0;
    end else if (rng_valid) begin
      case (rng_kind)
        OPEN: begin
          used_q[rng_index] <= 1'b1;
          real_q[rng_index] <= 1'b0;
        end
        REAL: real_q[rng_index] <= used_q[rng_index];
        CLOSE: begin
          used_q[rng_index] <= 1'b0;
          real_q[rng_index] <= 1'b0;
        end
        default: ;
      endcase
    end
  end

  a_open_free :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      (rng_valid && rng_kind == OPEN) |-> !used_q[rng_index])
  else $error("%m: open of used slot %0d", rng_index);

  a_event_used :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      (rng_valid && (rng_kind == REAL || rng_kind == UPDATE)) |-> used_q[rng_index])
  else $error("%m: range event %0d for free slot %0d", rng_kind, rng_index);

  // Only a real, still open range is requested or released.
  logic req_closing;
  logic rel_closing;

  assign req_closing = rng_valid && rng_kind == CLOSE && rng_index == {gap_req_channel, gap_req_slot};
  assign rel_closing = rng_valid && rng_kind == CLOSE && rng_index == {gap_rel_channel, gap_rel_slot};

  a_req_real :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      gap_req_valid |-> real_q[{gap_req_channel, gap_req_slot}] && !req_closing)
  else
    $error(
        "%m: request for slot %0d, which is not a real open range", {gap_req_channel, gap_req_slot}
    );

  a_rel_real :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      gap_rel_valid |-> real_q[{gap_rel_channel, gap_rel_slot}] && !rel_closing)
  else
    $error(
        "%m: release of slot %0d, which is not a real open range", {gap_rel_channel, gap_rel_slot}
    );

  // PORTS
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({gap_req_valid, gap_rel_valid}))
  else $error("%m: port valid unknown");

  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      (gap_req_valid && !gap_req_ready) ##1 gap_req_valid |-> $stable(
      {gap_req_channel, gap_req_slot, gap_req_retry}
  ))
  else $error("%m: request changed while waiting");

  a_rel_stable :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      (gap_rel_valid && !gap_rel_ready) ##1 gap_rel_valid |-> $stable(
      {gap_rel_channel, gap_rel_slot, gap_rel_reason}
  ))
  else $error("%m: release changed while waiting");

  a_req_count :
  assert property (@(posedge clk) disable iff (!rst_n || clear) gap_req_valid |-> gap_req_count != 0)
  else $error("%m: request for 0 messages");

  a_rel_reason :
  assert property (@(posedge clk) disable iff (!rst_n || clear) gap_rel_valid |-> gap_rel_reason != 2'd3)
  else $error("%m: release reason %0d", gap_rel_reason);

  // SLOT INVARIANTS
  // A pending request belongs to a requested slot, a sent release to a released one,
  // and a FEC failure mark to a real one.
  logic pending_ok;
  logic sent_ok;
  logic mark_ok;

  always_comb begin
    pending_ok = 1'b1;
    sent_ok    = 1'b1;
    mark_ok    = 1'b1;
    for (int i = 0; i < 256; i++) begin
      if (req_pending_q[i] && state_q[i*3+:3] != ST_REQ) pending_ok = 1'b0;
      if (rel_sent_q[i] && state_q[i*3+:3] < 3'd5) sent_ok = 1'b0;
      if (fail_mark_q[i] && state_q[i*3+:3] < ST_SKEW) mark_ok = 1'b0;
    end
  end

  a_pending_state :
  assert property (@(posedge clk) disable iff (!rst_n) pending_ok)
  else $error("%m: request pending on a slot that is not requested");

  a_sent_state :
  assert property (@(posedge clk) disable iff (!rst_n) sent_ok)
  else $error("%m: release sent on a slot that is not released");

  a_mark_state :
  assert property (@(posedge clk) disable iff (!rst_n) mark_ok)
  else $error("%m: FEC failure mark on a slot that is not real");

  // PROGRESS
  // A real range is declared at most 260 cycles after its skew window, counted from
  // the cycle its state became skew. The bound uses the present SKEW_WINDOW, so a
  // test that shortens it while ranges wait must not rely on this check.
  localparam int LATE = 260;
  int   skew_cycles[256];
  logic skew_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < 256; i++) skew_cycles[i] <= 0;
    end else begin
      for (int i = 0; i < 256; i++)
      skew_cycles[i] <= (state_q[i*3+:3] == ST_SKEW) ? skew_cycles[i] + 1 : 0;
    end
  end

  always_comb begin
    skew_ok = 1'b1;
    for (int i = 0; i < 256; i++) if (skew_cycles[i] > int'(csr_skew_window) + LATE) skew_ok = 1'b0;
  end

  a_declared :
  assert property (@(posedge clk) disable iff (!rst_n) skew_ok)
  else $error("%m: a range stayed undeclared past its skew window");

  // COVER
  c_request :
  cover property (@(posedge clk) disable iff (!rst_n) gap_req_valid && gap_req_ready && !gap_req_retry);
  c_retry :
  cover property (@(posedge clk) disable iff (!rst_n) gap_req_valid && gap_req_ready && gap_req_retry);
  c_release_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) gap_rel_valid && gap_rel_ready && gap_rel_reason == 2'd0);
  c_release_retries :
  cover property (@(posedge clk) disable iff (!rst_n) gap_rel_valid && gap_rel_ready && gap_rel_reason == 2'd1);
  c_release_overflow :
  cover property (@(posedge clk) disable iff (!rst_n) gap_rel_valid && gap_rel_ready && gap_rel_reason == 2'd2);

endmodule

bind hfh_gap hfh_gap_chk u_hfh_gap_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .clear          (clear),
    .rng_valid      (rng_valid),
    .rng_kind       (rng_kind),
    .rng_channel    (rng_channel),
    .rng_slot       (rng_slot),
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
    .gap_rel_reason (gap_rel_reason),
    .state_q        (state_q),
    .req_pending_q  (req_pending_q),
    .rel_sent_q     (rel_sent_q),
    .fail_mark_q    (fail_mark_q),
    .csr_skew_window(csr_skew_window)
);
