// Job, slot and event assertions between the FEC units inside hfh_fec.

module hfh_fec_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        clear,
    input logic        job_valid,
    input logic [ 1:0] job_slot,
    input logic        job_slow,
    input logic        done_valid,
    input logic [ 1:0] done_slot,
    input logic        wgt_valid,
    input logic [ 1:0] wgt_slot,
    input logic        era_done_valid,
    input logic [ 1:0] era_done_slot,
    input logic        kes_done_valid,
    input logic [ 1:0] kes_done_slot,
    input logic        fix_rd_valid,
    input logic [ 1:0] fix_rd_slot,
    input logic        kes_rd_valid,
    input logic [ 1:0] kes_rd_slot,
    input logic        kes_wr_valid,
    input logic [ 1:0] kes_wr_slot,
    input logic [41:0] syn_event,
    input logic [41:0] fix_event,
    input logic        fail_valid,
    input logic        idle
);

  // Slots with a job that hfh_fix has not finished, and which of them are slow
  logic [3:0] open_q;
  logic [3:0] slow_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 4'd0;
      slow_q <= 4'd0;
    end else if (clear) begin
      open_q <= 4'd0;
      slow_q <= 4'd0;
    end else begin
      if (done_valid) open_q[done_slot] <= 1'b0;
      if (job_valid) begin
        open_q[job_slot] <= 1'b1;
        slow_q[job_slot] <= job_slow;
      end
    end
  end

  // JOBS AND SLOTS
  a_job_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n || clear) job_valid |-> !open_q[job_slot])
  else $error("%m: job for slot %0d, whose previous job is not finished", job_slot);

  a_done_open :
  assert property (@(posedge clk) disable iff (!rst_n || clear) done_valid |-> open_q[done_slot])
  else $error("%m: slot done for slot %0d, which has no job", done_slot);

  a_weights_open :
  assert property (@(posedge clk) disable iff (!rst_n || clear) wgt_valid |->
      (open_q[wgt_slot] && !slow_q[wgt_slot]))
  else $error("%m: weights for slot %0d, which has no fast job", wgt_slot);

  a_era_done_open :
  assert property (@(posedge clk) disable iff (!rst_n || clear) era_done_valid |->
      (open_q[era_done_slot] && !slow_q[era_done_slot]))
  else $error("%m: weights done for slot %0d, which has no fast job", era_done_slot);

  a_kes_done_open :
  assert property (@(posedge clk) disable iff (!rst_n || clear) kes_done_valid |->
      (open_q[kes_done_slot] && slow_q[kes_done_slot]))
  else $error("%m: decode done for slot %0d, which has no slow job", kes_done_slot);

  // SLOT WORDS
  a_fix_kes_apart :
  assert property (@(posedge clk) disable iff (!rst_n || clear) fix_rd_valid |->
      !((kes_rd_valid && kes_rd_slot == fix_rd_slot) ||
        (kes_wr_valid && kes_wr_slot == fix_rd_slot)))
  else $error("%m: hfh_fix and hfh_kes use slot %0d in one cycle", fix_rd_slot);

  a_fix_reads_open :
  assert property (@(posedge clk) disable iff (!rst_n || clear) fix_rd_valid |->
      open_q[fix_rd_slot])
  else $error("%m: hfh_fix reads slot %0d, which has no job", fix_rd_slot);

  // EVENTS
  // The top level merges the units' counter events by OR.
  a_events_disjoint :
  assert property (@(posedge clk) disable iff (!rst_n) (syn_event & fix_event) == '0)
  else $error("%m: hfh_syn and hfh_fix raise the same counter event");

  a_status_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {job_valid, done_valid, fail_valid, idle, syn_event, fix_event}
  ))
  else $error("%m: unknown job, done, failure, idle or event output");

endmodule

bind hfh_fec hfh_fec_chk u_hfh_fec_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .clear         (clear),
    .job_valid     (syn_job_valid),
    .job_slot      (syn_job_slot),
    .job_slow      (syn_job_data[HFH_JOB_SLOW]),
    .done_valid    (fix_slot_done_valid),
    .done_slot     (fix_slot_done_slot),
    .wgt_valid     (era_fix_wgt_valid),
    .wgt_slot      (era_fix_wgt_slot),
    .era_done_valid(era_fix_done_valid),
    .era_done_slot (era_fix_done_slot),
    .kes_done_valid(kes_fix_done_valid),
    .kes_done_slot (kes_fix_done_slot),
    .fix_rd_valid  (fix_syn_rd_valid),
    .fix_rd_slot   (fix_syn_rd_slot),
    .kes_rd_valid  (kes_syn_rd_valid),
    .kes_rd_slot   (kes_syn_rd_slot),
    .kes_wr_valid  (kes_syn_wr_valid),
    .kes_wr_slot   (kes_syn_wr_slot),
    .syn_event     (syn_event),
    .fix_event     (fix_event),
    .fail_valid    (fec_fail_valid),
    .idle          (fec_idle)
);
