// Job, weight order and hand-off assertions for hfh_era.

module hfh_era_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         clear,
    input logic         job_valid,
    input logic [  1:0] job_slot,
    input logic [  6:0] job_n,
    input logic [  6:0] job_k,
    input logic         job_slow,
    input logic [ 63:0] job_erase,
    input logic [  3:0] pend_valid,
    input logic         wgt_valid,
    input logic [  1:0] wgt_slot,
    input logic [  5:0] wgt_pos,
    input logic         done_valid,
    input logic [  1:0] done_slot,
    input logic         kes_valid,
    input logic         kes_ready,
    input logic [  1:0] kes_slot,
    input logic [  4:0] kes_e,
    input logic [213:0] kes_fields,
    input logic         idle
);

  // MODEL OF THE OUTSTANDING JOBS
  logic [ 3:0] fast_open;
  logic [ 3:0] slow_open;
  logic [63:0] expect_mask[4];
  logic [ 3:0] any_weight;
  logic [ 5:0] last_pos   [4];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n || clear) begin
      fast_open  <= '0;
      slow_open  <= '0;
      any_weight <= '0;
    end else begin
      if (job_valid) begin
        fast_open[job_slot]   <= !job_slow;
        slow_open[job_slot]   <= job_slow;
        expect_mask[job_slot] <= job_erase & ((64'd1 << job_k) - 64'd1);
        any_weight[job_slot]  <= 1'b0;
      end
      if (wgt_valid) begin
        expect_mask[wgt_slot][wgt_pos] <= 1'b0;
        any_weight[wgt_slot]           <= 1'b1;
        last_pos[wgt_slot]             <= wgt_pos;
      end
      if (done_valid) begin
        fast_open[done_slot] <= 1'b0;
      end
      if (kes_valid && kes_ready) begin
        slow_open[kes_slot] <= 1'b0;
      end
    end
  end

  // JOBS
  a_job_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n || clear) job_valid |->
      !pend_valid[job_slot] && !fast_open[job_slot] && !slow_open[job_slot])
  else $error("%m: job for slot %0d while its previous job is open", job_slot);

  a_job_shape :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid |->
      (job_n <= 7'd64 && job_k < job_n && job_n - job_k <= 7'd16
       && $countones(
      job_erase
  ) <= job_n - job_k && (job_erase >> job_n) == 64'd0))
  else
    $error(
        "%m: job with n %0d, k %0d and %0d erased positions", job_n, job_k, $countones(job_erase)
    );

  // WEIGHTS
  a_weight_expected :
  assert property (@(posedge clk) disable iff (!rst_n || clear) wgt_valid |->
      (fast_open[wgt_slot] && expect_mask[wgt_slot][wgt_pos]))
  else $error("%m: weights for position %0d of slot %0d not expected", wgt_pos, wgt_slot);

  a_weight_order :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      (wgt_valid && any_weight[wgt_slot]) |-> wgt_pos > last_pos[wgt_slot])
  else $error("%m: weights of position %0d after position %0d", wgt_pos, last_pos[wgt_slot]);

  a_done_complete :
  assert property (@(posedge clk) disable iff (!rst_n || clear) done_valid |->
      (fast_open[done_slot] && expect_mask[done_slot] == 64'd0))
  else $error("%m: done for slot %0d with weights missing or no fast job", done_slot);

  a_done_after_weight :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      !(done_valid && wgt_valid && done_slot == wgt_slot))
  else $error("%m: done in the cycle of a weight of the same slot");

  // HAND-OFF TO HFH_KES
  a_kes_expected :
  assert property (@(posedge clk) disable iff (!rst_n || clear) (kes_valid && kes_ready) |->
      slow_open[kes_slot])
  else $error("%m: locator for slot %0d without a slow job", kes_slot);

  a_kes_hold :
  assert property (@(posedge clk) disable iff (!rst_n || clear) (kes_valid && !kes_ready) |=>
      (kes_valid && $stable(
      {kes_slot, kes_e, kes_fields}
  )))
  else $error("%m: locator offer dropped or changed before it was taken");

  a_kes_e_bound :
  assert property (@(posedge clk) disable iff (!rst_n) kes_valid |-> kes_e <= 5'd16)
  else $error("%m: %0d erased positions", kes_e);

  // KNOWN CONTROLS
  a_controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {job_valid, wgt_valid, done_valid, kes_valid, kes_ready, idle}
  ))
  else $error("%m: unknown control");

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n || clear) idle |->
      (fast_open == 4'd0 && slow_open == 4'd0))
  else $error("%m: idle with a job open");

endmodule

bind hfh_era hfh_era_chk u_hfh_era_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .clear     (clear),
    .job_valid (syn_job_valid),
    .job_slot  (syn_job_slot),
    .job_n     (syn_job_data[HFH_JOB_N+:7]),
    .job_k     (syn_job_data[HFH_JOB_K+:7]),
    .job_slow  (syn_job_data[HFH_JOB_SLOW]),
    .job_erase (syn_job_data[HFH_JOB_ERASE+:64]),
    .pend_valid(pend_valid_q),
    .wgt_valid (era_fix_wgt_valid),
    .wgt_slot  (era_fix_wgt_slot),
    .wgt_pos   (era_fix_wgt_pos),
    .done_valid(era_fix_done_valid),
    .done_slot (era_fix_done_slot),
    .kes_valid (era_kes_valid),
    .kes_ready (kes_era_ready),
    .kes_slot  (era_kes_slot),
    .kes_e     (era_kes_e),
    .kes_fields({era_kes_n, era_kes_k, era_kes_b, era_kes_erase, era_kes_locator}),
    .idle      (era_idle)
);
