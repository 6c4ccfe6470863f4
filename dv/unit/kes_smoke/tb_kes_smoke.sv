// Smoke test of hfh_era and hfh_kes with a behavioral slot memory in place of hfh_syn.

`timescale 1ns / 1ps

module tb_kes_smoke;

  `include "hfh_defs.vh"
  `include "hfh_fec_defs.vh"

  localparam int WORDS = HFH_SYN_WORDS;
  localparam int COLUMNS = 1478;
  localparam int TIMEOUT = 20000;
  localparam int SLOW_TARGET = 9000;  // 1,478 columns from block close to the last write

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic clear = 1'b0;

  always #1.389 clk = ~clk;

  // DUT
  logic                     syn_job_valid = 1'b0;
  logic [              1:0] syn_job_slot = '0;
  logic [HFH_FEC_JOB_W-1:0] syn_job_data = '0;
  logic                     era_fix_wgt_valid;
  logic [              1:0] era_fix_wgt_slot;
  logic [              5:0] era_fix_wgt_pos;
  logic [            127:0] era_fix_wgt_data;
  logic                     era_fix_done_valid;
  logic [              1:0] era_fix_done_slot;
  logic                     era_kes_valid;
  logic                     kes_era_ready;
  logic [              1:0] era_kes_slot;
  logic [              6:0] era_kes_n;
  logic [              6:0] era_kes_k;
  logic [              7:0] era_kes_b;
  logic [              4:0] era_kes_e;
  logic [             63:0] era_kes_erase;
  logic [            127:0] era_kes_locator;
  logic                     era_idle;
  logic                     kes_syn_rd_valid;
  logic [              1:0] kes_syn_rd_slot;
  logic [              7:0] kes_syn_rd_word;
  logic [           1023:0] syn_kes_rd_data;
  logic                     kes_syn_wr_valid;
  logic [              1:0] kes_syn_wr_slot;
  logic [              7:0] kes_syn_wr_word;
  logic [           1023:0] kes_syn_wr_data;
  logic                     kes_fix_fail_valid;
  logic [              1:0] kes_fix_fail_slot;
  logic [             10:0] kes_fix_fail_column;
  logic                     kes_fix_done_valid;
  logic [              1:0] kes_fix_done_slot;
  logic                     fix_kes_abandon_valid = 1'b0;
  logic [              1:0] fix_kes_abandon_slot = '0;
  logic                     kes_idle;

  hfh_era u_era (
      .clk               (clk),
      .rst_n             (rst_n),
      .clear             (clear),
      .syn_job_valid     (syn_job_valid),
      .syn_job_slot      (syn_job_slot),
      .syn_job_data      (syn_job_data),
      .era_fix_wgt_valid (era_fix_wgt_valid),
      .era_fix_wgt_slot  (era_fix_wgt_slot),
      .era_fix_wgt_pos   (era_fix_wgt_pos),
      .era_fix_wgt_data  (era_fix_wgt_data),
      .era_fix_done_valid(era_fix_done_valid),
      .era_fix_done_slot (era_fix_done_slot),
      .era_kes_valid     (era_kes_valid),
      .kes_era_ready     (kes_era_ready),
      .era_kes_slot      (era_kes_slot),
      .era_kes_n         (era_kes_n),
      .era_kes_k         (era_kes_k),
      .era_kes_b         (era_kes_b),
      .era_kes_e         (era_kes_e),
      .era_kes_erase     (era_kes_erase),
      .era_kes_locator   (era_kes_locator),
      .era_idle          (era_idle)
  );

  hfh_kes u_kes (
      .clk                  (clk),
      .rst_n                (rst_n),
      .clear                (clear),
      .era_kes_valid        (era_kes_valid),
      .kes_era_ready        (kes_era_ready),
      .era_kes_slot         (era_kes_slot),
      .era_kes_n            (era_kes_n),
      .era_kes_k            (era_kes_k),
      .era_kes_b            (era_kes_b),
      .era_kes_e            (era_kes_e),
      .era_kes_erase        (era_kes_erase),
      .era_kes_locator      (era_kes_locator),
      .kes_syn_rd_valid     (kes_syn_rd_valid),
      .kes_syn_rd_slot      (kes_syn_rd_slot),
      .kes_syn_rd_word      (kes_syn_rd_word),
      .syn_kes_rd_data      (syn_kes_rd_data),
      .kes_syn_wr_valid     (kes_syn_wr_valid),
      .kes_syn_wr_slot      (kes_syn_wr_slot),
      .kes_syn_wr_word      (kes_syn_wr_word),
      .kes_syn_wr_data      (kes_syn_wr_data),
      .kes_fix_fail_valid   (kes_fix_fail_valid),
      .kes_fix_fail_slot    (kes_fix_fail_slot),
      .kes_fix_fail_column  (kes_fix_fail_column),
      .kes_fix_done_valid   (kes_fix_done_valid),
      .kes_fix_done_slot    (kes_fix_done_slot),
      .fix_kes_abandon_valid(fix_kes_abandon_valid),
      .fix_kes_abandon_slot (fix_kes_abandon_slot),
      .kes_idle             (kes_idle)
  );

  // SLOT MEMORY
  // Read data comes HFH_FEC_SYN_RD_LAT cycles after the read, from a register.
  logic [1023:0] memory             [   HFH_SLOTS*WORDS];
  logic [1023:0] read_pipe          [HFH_FEC_SYN_RD_LAT];
  int            errors = 0;
  int            monitor_errors = 0;
  int            writes             [         HFH_SLOTS];
  int            cycle = 0;

  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
    read_pipe[0] <= kes_syn_rd_valid ? memory[kes_syn_rd_slot*WORDS+kes_syn_rd_word] : 'x;
    for (int i = 1; i < HFH_FEC_SYN_RD_LAT; i++) begin
      read_pipe[i] <= read_pipe[i-1];
    end
    if (kes_syn_wr_valid) begin
      memory[kes_syn_wr_slot*WORDS+kes_syn_wr_word] <= kes_syn_wr_data;
      writes[kes_syn_wr_slot] <= writes[kes_syn_wr_slot] + 1;
    end
  end

  assign syn_kes_rd_data = read_pipe[HFH_FEC_SYN_RD_LAT-1];

  // PER-SLOT EXPECTATIONS AND CAPTURE
  string          slot_name        [HFH_SLOTS];
  logic           slot_open        [HFH_SLOTS];
  logic           slot_abandon     [HFH_SLOTS];
  logic           slot_slow        [HFH_SLOTS];
  logic           slot_queued      [HFH_SLOTS];
  int             slot_start       [HFH_SLOTS];
  int             slot_first_weight[HFH_SLOTS];
  int             slot_erased      [HFH_SLOTS];
  logic  [1023:0] expect_words     [HFH_SLOTS] [  WORDS];
  logic           expect_fail      [HFH_SLOTS] [COLUMNS];
  logic           fail_seen        [HFH_SLOTS] [COLUMNS];
  logic  [ 127:0] weight_seen      [HFH_SLOTS] [     64];
  logic  [  63:0] weight_pos_seen  [HFH_SLOTS];

  always_ff @(posedge clk) begin
    if (kes_fix_fail_valid) begin
      if (fail_seen[kes_fix_fail_slot][kes_fix_fail_column]) begin
        $display("ERROR column %0d of slot %0d reported twice", kes_fix_fail_column,
                 kes_fix_fail_slot);
        monitor_errors <= monitor_errors + 1;
      end
      fail_seen[kes_fix_fail_slot][kes_fix_fail_column] <= 1'b1;
    end
    if (era_fix_wgt_valid) begin
      if (weight_pos_seen[era_fix_wgt_slot] == 0) begin
        slot_first_weight[era_fix_wgt_slot] <= cycle;
      end
      weight_seen[era_fix_wgt_slot][era_fix_wgt_pos]     <= era_fix_wgt_data;
      weight_pos_seen[era_fix_wgt_slot][era_fix_wgt_pos] <= 1'b1;
    end
  end

  // CHECKS AT DONE
  // The testbench drives and samples on the falling edge, away from the design's edge.
  task automatic check_fast(int slot);
    int            wfile;
    int            pos;
    logic  [127:0] want;
    logic  [ 63:0] left;
    string         name = slot_name[slot];
    left = weight_pos_seen[slot];
    if (left != 0) begin
      $display("INFO %s: first weights %0d cycles after the job, done after %0d", name,
               slot_first_weight[slot] - slot_start[slot], cycle - slot_start[slot]);
    end else begin
      $display("INFO %s: no weights, done %0d cycles after the job", name,
               cycle - slot_start[slot]);
    end
    wfile = $fopen({vectors, "/", name, "_wgt.hex"}, "r");
    while ($fscanf(
        wfile, "%h %h\n", pos, want
    ) == 2) begin
      if (!left[pos] || weight_seen[slot][pos] !== want) begin
        $display("ERROR %s: weights of position %0d are %h, expected %h", name, pos,
                 weight_seen[slot][pos], want);
        errors++;
      end
      left[pos] = 1'b0;
    end
    $fclose(wfile);
    if (left != 0) begin
      $display("ERROR %s: weights for positions %h not expected", name, left);
      errors++;
    end
    slot_open[slot] = 1'b0;
  endtask

  task automatic check_slow(int slot);
    int    done_cycle = cycle - slot_start[slot];
    int    mismatches = 0;
    string name = slot_name[slot];
    string note = "";
    slot_open[slot] = 1'b0;
    if (slot_abandon[slot]) begin
      $display("INFO %s: abandoned, done %0d cycles after the job, %0d words written", name,
               done_cycle, writes[slot]);
      if (writes[slot] >= WORDS) begin
        $display("ERROR %s: every word written despite the abandon", name);
        errors++;
      end
      return;
    end
    for (int w = 0; w < WORDS; w++) begin
      for (int c = 0; c < 8; c++) begin
        if (8 * w + c < COLUMNS &&
            memory[slot*WORDS+w][128*c+:128] !== expect_words[slot][w][128*c+:128]) begin
          if (mismatches < 5) begin
            $display("ERROR %s: column %0d is %h, expected %h", name, 8 * w + c,
                     memory[slot*WORDS+w][128*c+:128], expect_words[slot][w][128*c+:128]);
          end
          mismatches++;
        end
      end
    end
    for (int c = 0; c < COLUMNS; c++) begin
      if (fail_seen[slot][c] !== expect_fail[slot][c]) begin
        if (mismatches < 10) begin
          $display("ERROR %s: column %0d fail %b, expected %b", name, c, fail_seen[slot][c],
                   expect_fail[slot][c]);
        end
        mismatches++;
      end
    end
    errors += mismatches;
    if (slot_queued[slot]) begin
      note = " (queued behind another slow job)";
    end
    $display("INFO %s: e %0d, done %0d cycles after the job%s, %0d mismatches", name,
             slot_erased[slot], done_cycle, note, mismatches);
    // The target applies to a block that finds the slow path free
    if (!slot_queued[slot] && done_cycle > SLOW_TARGET) begin
      $display("ERROR %s: %0d cycles, above the target of %0d", name, done_cycle, SLOW_TARGET);
      errors++;
    end
  endtask

  always @(negedge clk) begin
    if (rst_n && era_fix_done_valid) begin
      if (!slot_open[era_fix_done_slot]) begin
        $display("ERROR hfh_era done for slot %0d without a job", era_fix_done_slot);
        errors++;
      end else begin
        check_fast(era_fix_done_slot);
      end
    end
    if (rst_n && kes_fix_done_valid) begin
      if (!slot_open[kes_fix_done_slot]) begin
        $display("ERROR hfh_kes done for slot %0d without a job", kes_fix_done_slot);
        errors++;
      end else begin
        check_slow(kes_fix_done_slot);
      end
    end
  end

  // JOBS
  string vectors;
  string name;
  int    file;
  int    slot;
  int    n;
  int    k;
  int    b;
  int    slow;
  int    abandon_at;
  string cut;
  int    cut_at;
  int    gap;
  logic [63:0] erase;

  task automatic send_job();
    logic [1023:0] input_words [  WORDS];
    logic [1023:0] output_words[  WORDS];
    logic          fails       [COLUMNS];
    if (slow != 0) begin
      $readmemh({vectors, "/", name, "_in.hex"}, input_words);
      $readmemh({vectors, "/", name, "_out.hex"}, output_words);
      $readmemb({vectors, "/", name, "_fail.hex"}, fails);
      for (int w = 0; w < WORDS; w++) begin
        memory[slot*WORDS+w]  = input_words[w];
        expect_words[slot][w] = output_words[w];
      end
      for (int c = 0; c < COLUMNS; c++) begin
        expect_fail[slot][c] = fails[c];
        fail_seen[slot][c]   = 1'b0;
      end
    end
    slot_queued[slot] = 1'b0;
    for (int s = 0; s < HFH_SLOTS; s++) begin
      if (slot_open[s] && slot_slow[s] && slow != 0) begin
        slot_queued[slot] = 1'b1;
      end
    end
    slot_slow[slot]                 = (slow != 0);
    weight_pos_seen[slot]           = '0;
    writes[slot]                    = 0;
    slot_name[slot]                 = name;
    slot_open[slot]                 = 1'b1;
    slot_abandon[slot]              = (abandon_at > 0);
    slot_start[slot]                = cycle;
    slot_erased[slot]               = $countones(erase);
    syn_job_data                    = '0;
    syn_job_data[HFH_JOB_N+:7]      = n[6:0];
    syn_job_data[HFH_JOB_K+:7]      = k[6:0];
    syn_job_data[HFH_JOB_B+:8]      = b[7:0];
    syn_job_data[HFH_JOB_SLOW]      = slow[0];
    syn_job_data[HFH_JOB_ERASE+:64] = erase;
    syn_job_slot                    = slot[1:0];
    syn_job_valid                   = 1'b1;
    @(negedge clk);
    syn_job_valid = 1'b0;
    if (abandon_at > 0) begin
      fork
        begin
          automatic int abandon_slot = slot;
          repeat (abandon_at - 1) @(negedge clk);
          fix_kes_abandon_valid = 1'b1;
          fix_kes_abandon_slot  = abandon_slot[1:0];
          @(negedge clk);
          fix_kes_abandon_valid = 1'b0;
        end
      join_none
    end
  endtask

  // A clear or a reset ends every job without a done pulse. The next job goes in the
  // first cycle after it.
  task automatic cut_job();
    repeat (cut_at) @(negedge clk);
    $display("INFO %s: %s after %0d cycles, %0d words written", name, cut, cut_at, writes[slot]);
    if (cut == "clear") begin
      clear = 1'b1;
      @(negedge clk);
      clear = 1'b0;
    end else begin
      rst_n = 1'b0;
      repeat (3) @(negedge clk);
      rst_n = 1'b1;
    end
    for (int s = 0; s < HFH_SLOTS; s++) begin
      slot_open[s] = 1'b0;
    end
  endtask

  function automatic logic any_open();
    for (int s = 0; s < HFH_SLOTS; s++) begin
      if (slot_open[s]) return 1'b1;
    end
    return 1'b0;
  endfunction

  initial begin
    int waited;
    for (int s = 0; s < HFH_SLOTS; s++) begin
      slot_open[s]       = 1'b0;
      slot_slow[s]       = 1'b0;
      weight_pos_seen[s] = '0;
      writes[s]          = 0;
    end
    if (!$value$plusargs("vectors=%s", vectors)) begin
      $display("TEST FAIL no +vectors");
      $finish;
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);
    file = $fopen({vectors, "/jobs.txt"}, "r");
    if (file == 0) begin
      $display("TEST FAIL no jobs.txt");
      $finish;
    end
    while ($fscanf(
        file,
        "%s %d %d %d %d %d %h %d %d %s %d\n",
        name,
        slot,
        n,
        k,
        b,
        slow,
        erase,
        abandon_at,
        gap,
        cut,
        cut_at
    ) == 11) begin
      send_job();
      if (cut != "none") begin
        cut_job();
      end else if (gap >= 0) begin
        repeat (gap) @(negedge clk);
      end else begin
        waited = 0;
        while (any_open() && waited < TIMEOUT) begin
          @(negedge clk);
          waited++;
        end
        if (waited >= TIMEOUT) begin
          $display("ERROR %s: jobs still open after %0d cycles", name, TIMEOUT);
          errors++;
        end
        repeat (5) @(negedge clk);
      end
    end
    $fclose(file);
    if (!era_idle || !kes_idle) begin
      $display("ERROR units not idle at the end");
      errors++;
    end
    errors += monitor_errors;
    if (errors == 0) begin
      $display("TEST PASS");
    end else begin
      $display("TEST FAIL %0d errors", errors);
    end
    $finish;
  end

endmodule
