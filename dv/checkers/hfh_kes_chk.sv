// Word order, slot ownership, failure report and solver assertions for hfh_kes.

module hfh_kes_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        clear,
    input logic        job_valid,
    input logic        job_ready,
    input logic [ 1:0] job_slot,
    input logic [ 6:0] job_n,
    input logic [ 6:0] job_k,
    input logic [ 4:0] job_e,
    input logic [63:0] job_erase,
    input logic        rd_valid,
    input logic [ 1:0] rd_slot,
    input logic [ 7:0] rd_word,
    input logic        wr_valid,
    input logic [ 1:0] wr_slot,
    input logic [ 7:0] wr_word,
    input logic        fail_valid,
    input logic [ 1:0] fail_slot,
    input logic [10:0] fail_column,
    input logic        done_valid,
    input logic [ 1:0] done_slot,
    input logic        abandon_valid,
    input logic [ 1:0] abandon_slot,
    input logic        idle
);

  localparam int WORDS = 185;
  localparam int COLUMNS = 1478;

  // MODEL OF THE CURRENT JOB
  logic       active;
  logic       abandoned;
  logic [1:0] slot;
  int         reads;
  int         writes;
  int         last_fail;
  logic [3:0] pending;  // abandoned before the job reached hfh_kes
  logic       done_late;
  logic [1:0] done_late_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n || clear) begin
      active    <= 1'b0;
      abandoned <= 1'b0;
      reads     <= 0;
      writes    <= 0;
      last_fail <= -1;
      pending   <= '0;
      done_late <= 1'b0;
    end else begin
      done_late      <= done_valid;
      done_late_slot <= done_slot;
      if (abandon_valid) begin
        if (active && abandon_slot == slot) begin
          abandoned <= 1'b1;
        end else if (!(done_late && abandon_slot == done_late_slot)) begin
          pending[abandon_slot] <= 1'b1;
        end
      end
      if (rd_valid) begin
        reads <= reads + 1;
      end
      if (wr_valid) begin
        writes <= writes + 1;
      end
      if (fail_valid) begin
        last_fail <= fail_column;
      end
      if (done_valid) begin
        active <= 1'b0;
      end

      // The next job may be taken in the cycle of the done pulse
      if (job_valid && job_ready) begin
        active            <= 1'b1;
        abandoned         <= pending[job_slot] || (abandon_valid && abandon_slot == job_slot);
        pending[job_slot] <= 1'b0;
        slot              <= job_slot;
        reads             <= 0;
        writes            <= 0;
        last_fail         <= -1;
      end
    end
  end

  // JOBS
  a_job_shape :
  assert property (@(posedge clk) disable iff (!rst_n) (job_valid && job_ready) |->
      (job_n <= 7'd64 && job_k < job_n && job_n - job_k <= 7'd16 && job_e <= job_n - job_k
       && $countones(
      job_erase
  ) == job_e && (job_erase >> job_n) == 64'd0))
  else $error("%m: job with n %0d, k %0d, e %0d", job_n, job_k, job_e);

  a_job_idle :
  assert property (@(posedge clk) disable iff (!rst_n || clear) (job_valid && job_ready) |->
      (!active || done_valid))
  else $error("%m: job taken while another is active");

  a_job_hold :
  assert property (@(posedge clk) disable iff (!rst_n || clear) (job_valid && !job_ready) |=>
      job_valid && $stable(
      {job_slot, job_n, job_k, job_e, job_erase}
  ))
  else $error("%m: job offer dropped or changed before it was taken");

  // WORDS
  a_read_order :
  assert property (@(posedge clk) disable iff (!rst_n || clear) rd_valid |->
      (active && !abandoned && rd_slot == slot && rd_word == reads && reads < WORDS))
  else
    $error(
        "%m: read of word %0d of slot %0d, expected word %0d of slot %0d",
        rd_word,
        rd_slot,
        reads,
        slot
    );

  a_write_order :
  assert property (@(posedge clk) disable iff (!rst_n || clear) wr_valid |->
      (active && !abandoned && wr_slot == slot && wr_word == writes && writes < WORDS
       && wr_word < reads))
  else
    $error(
        "%m: write of word %0d of slot %0d, expected word %0d of slot %0d",
        wr_word,
        wr_slot,
        writes,
        slot
    );

  a_read_write_apart :
  assert property (@(posedge clk) disable iff (!rst_n) (rd_valid && wr_valid) |->
      rd_word != wr_word)
  else $error("%m: read and write of word %0d in one cycle", rd_word);

  // FAILURES AND DONE
  a_fail_order :
  assert property (@(posedge clk) disable iff (!rst_n || clear) fail_valid |->
      (active && fail_slot == slot && int'(fail_column) > last_fail && fail_column < COLUMNS
       && int'(fail_column) / 8 < writes && !wr_valid))
  else $error("%m: failure of column %0d out of order or before its write", fail_column);

  a_done_complete :
  assert property (@(posedge clk) disable iff (!rst_n || clear) done_valid |->
      (active && done_slot == slot && (abandoned || writes == WORDS)))
  else $error("%m: done for slot %0d after %0d writes", done_slot, writes);

  a_no_write_after_abandon :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      (active && abandon_valid && abandon_slot == slot) |=> !wr_valid && !rd_valid && !fail_valid)
  else $error("%m: access to slot %0d after its abandon", slot);

  // KNOWN CONTROLS
  a_controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {job_valid, job_ready, rd_valid, wr_valid, fail_valid, done_valid, abandon_valid, idle}
  ))
  else $error("%m: unknown control");

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n || clear) idle |-> !rd_valid && !wr_valid)
  else $error("%m: access while idle");

endmodule

// The discrepancy equals the tracked Omega at degree e + r while L stays within the kept
// degree of Lambda, which ties the two stages of every iteration together.
module hfh_kes_solver_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       clear,
    input logic       active,
    input logic [4:0] block_e,
    input logic [4:0] iteration,
    input logic [4:0] length,
    input logic [7:0] discrepancy,
    input logic [7:0] omega_coefficient
);

  a_discrepancy_omega :
  assert property (@(posedge clk) disable iff (!rst_n || clear) (active && length <= 5'd8) |->
      discrepancy == omega_coefficient)
  else
    $error(
        "%m: discrepancy %02x but Omega coefficient %02x at degree %0d",
        discrepancy,
        omega_coefficient,
        block_e + iteration
    );

endmodule

bind hfh_kes hfh_kes_chk u_hfh_kes_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .clear        (clear),
    .job_valid    (era_kes_valid),
    .job_ready    (kes_era_ready),
    .job_slot     (era_kes_slot),
    .job_n        (era_kes_n),
    .job_k        (era_kes_k),
    .job_e        (era_kes_e),
    .job_erase    (era_kes_erase),
    .rd_valid     (kes_syn_rd_valid),
    .rd_slot      (kes_syn_rd_slot),
    .rd_word      (kes_syn_rd_word),
    .wr_valid     (kes_syn_wr_valid),
    .wr_slot      (kes_syn_wr_slot),
    .wr_word      (kes_syn_wr_word),
    .fail_valid   (kes_fix_fail_valid),
    .fail_slot    (kes_fix_fail_slot),
    .fail_column  (kes_fix_fail_column),
    .done_valid   (kes_fix_done_valid),
    .done_slot    (kes_fix_done_slot),
    .abandon_valid(fix_kes_abandon_valid),
    .abandon_slot (fix_kes_abandon_slot),
    .idle         (kes_idle)
);

bind hfh_kes_solver hfh_kes_solver_chk u_hfh_kes_solver_chk (
    .clk(clk),
    .rst_n(rst_n),
    .clear(clear),
    .active(active_q),
    .block_e(block_e),
    .iteration(first_iteration),
    .length(first_column ? length_q[1] : length_q[0]),
    .discrepancy(discrepancy),
    .omega_coefficient((first_column ? omega_q[1] : omega_q[0]) >> (8 * (block_e + first_iteration)))
);
