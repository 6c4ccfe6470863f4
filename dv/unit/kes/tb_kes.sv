// Unit testbench of hfh_kes: offers slow jobs, models the slot words and logs every write and failure.

module tb_kes;

  `include "hfh_defs.vh"
  `include "hfh_fec_defs.vh"

  localparam int SLOTS = HFH_SLOTS;
  localparam int SYN_DEPTH = SLOTS * HFH_SYN_WORDS;
  localparam int QUIET_END = 200;
  localparam int MAX_EVENTS = 256;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic clear = 1'b0;
  longint cycle = 0;

  always #5 clk = ~clk;

  // DUT PORTS
  logic job_valid;
  logic job_ready;
  logic [1:0] job_slot;
  logic [6:0] job_n;
  logic [6:0] job_k;
  logic [7:0] job_b;
  logic [4:0] job_e;
  logic [63:0] job_erase;
  logic [127:0] job_locator;
  logic rd_valid;
  logic [1:0] rd_slot;
  logic [7:0] rd_word;
  logic [HFH_SYN_WORD_W-1:0] rd_data = '0;
  logic wr_valid;
  logic [1:0] wr_slot;
  logic [7:0] wr_word;
  logic [HFH_SYN_WORD_W-1:0] wr_data;
  logic fail_valid;
  logic [1:0] fail_slot;
  logic [10:0] fail_column;
  logic done_valid;
  logic [1:0] done_slot;
  logic abandon_valid = 1'b0;
  logic [1:0] abandon_slot = '0;
  logic kes_idle;

`ifdef KES_WITH_ERA
  // hfh_era builds the locator from the job record, as in hfh_fec.
  logic syn_job_valid = 1'b0;
  logic [1:0] syn_job_slot = '0;
  logic [HFH_FEC_JOB_W-1:0] syn_job_data = '0;
  logic era_wgt_valid;
  logic [1:0] era_wgt_slot;
  logic [5:0] era_wgt_pos;
  logic [127:0] era_wgt_data;
  logic era_done_valid;
  logic [1:0] era_done_slot;
  logic era_idle;
  logic era_kes_valid;
  logic [1:0] era_kes_slot;
  logic [6:0] era_kes_n;
  logic [6:0] era_kes_k;
  logic [7:0] era_kes_b;
  logic [4:0] era_kes_e;
  logic [63:0] era_kes_erase;
  logic [127:0] era_kes_locator;

  hfh_era u_era (
      .clk               (clk),
      .rst_n             (rst_n),
      .clear             (clear),
      .syn_job_valid     (syn_job_valid),
      .syn_job_slot      (syn_job_slot),
      .syn_job_data      (syn_job_data),
      .era_fix_wgt_valid (era_wgt_valid),
      .era_fix_wgt_slot  (era_wgt_slot),
      .era_fix_wgt_pos   (era_wgt_pos),
      .era_fix_wgt_data  (era_wgt_data),
      .era_fix_done_valid(era_done_valid),
      .era_fix_done_slot (era_done_slot),
      .era_kes_valid     (era_kes_valid),
      .kes_era_ready     (job_ready),
      .era_kes_slot      (era_kes_slot),
      .era_kes_n         (era_kes_n),
      .era_kes_k         (era_kes_k),
      .era_kes_b         (era_kes_b),
      .era_kes_e         (era_kes_e),
      .era_kes_erase     (era_kes_erase),
      .era_kes_locator   (era_kes_locator),
      .era_idle          (era_idle)
  );

  always_comb begin
    job_valid = era_kes_valid;
    job_slot = era_kes_slot;
    job_n = era_kes_n;
    job_k = era_kes_k;
    job_b = era_kes_b;
    job_e = era_kes_e;
    job_erase = era_kes_erase;
    job_locator = era_kes_locator;
  end
`endif

  hfh_kes u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .clear                (clear),
      .era_kes_valid        (job_valid),
      .kes_era_ready        (job_ready),
      .era_kes_slot         (job_slot),
      .era_kes_n            (job_n),
      .era_kes_k            (job_k),
      .era_kes_b            (job_b),
      .era_kes_e            (job_e),
      .era_kes_erase        (job_erase),
      .era_kes_locator      (job_locator),
      .kes_syn_rd_valid     (rd_valid),
      .kes_syn_rd_slot      (rd_slot),
      .kes_syn_rd_word      (rd_word),
      .syn_kes_rd_data      (rd_data),
      .kes_syn_wr_valid     (wr_valid),
      .kes_syn_wr_slot      (wr_slot),
      .kes_syn_wr_word      (wr_word),
      .kes_syn_wr_data      (wr_data),
      .kes_fix_fail_valid   (fail_valid),
      .kes_fix_fail_slot    (fail_slot),
      .kes_fix_fail_column  (fail_column),
      .kes_fix_done_valid   (done_valid),
      .kes_fix_done_slot    (done_slot),
      .fix_kes_abandon_valid(abandon_valid),
      .fix_kes_abandon_slot (abandon_slot),
      .kes_idle             (kes_idle)
  );

  // SETTINGS
  string dir;
  int max_cycles = 200000;
  int jobs_expected = 0;
  int seed = 1;
  int log_fd;

  // EVENTS
  longint ev_cycle[MAX_EVENTS];
  string ev_line[MAX_EVENTS];
  int ev_count = 0;
  int ev_next = 0;
  string job_queue[$];

  task automatic load_events(string path);
    int fd;
    string line;
    longint at;
    string kind;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "ERROR cannot open %s", path);
    while ($fgets(line, fd) > 0) begin
      if ($sscanf(line, "%d %s", at, kind) != 2) continue;
      ev_cycle[ev_count] = at;
      ev_line[ev_count] = line;
      ev_count++;
    end
    $fclose(fd);
  endtask

  task automatic apply_events(longint next_cycle);
    longint at;
    string kind;
    int slot;
    while (ev_next < ev_count && ev_cycle[ev_next] <= next_cycle) begin
      void'($sscanf(ev_line[ev_next], "%d %s", at, kind));
      case (kind)
        "JOB": job_queue.push_back(ev_line[ev_next]);
        "CLEAR": begin
          // A datapath clear also drops the job waiting in hfh_era's output register.
          clear <= 1'b1;
`ifndef KES_WITH_ERA
          job_valid <= 1'b0;
`endif
          $fdisplay(log_fd, "%0d CLEAR", next_cycle);
        end
        "ABANDON": begin
          void'($sscanf(ev_line[ev_next], "%d %s %d", at, kind, slot));
          abandon_valid <= 1'b1;
          abandon_slot <= 2'(slot);
          $fdisplay(log_fd, "%0d ABANDON %0d", next_cycle, slot);
        end
        default: $fatal(1, "ERROR unknown event: %s", ev_line[ev_next]);
      endcase
      ev_next++;
    end
  endtask

  // Offer the next job once the previous one was taken; fields hold while valid.
  task automatic offer_job();
    longint at;
    string kind;
    int slot, n, k, b, e;
    logic [63:0] erase;
    logic [127:0] locator;
    logic [HFH_FEC_JOB_W-1:0] record;
`ifdef KES_WITH_ERA
    syn_job_valid <= 1'b0;
    if (job_queue.size() == 0) return;
    void'($sscanf(job_queue.pop_front(), "%d %s %d %d %d %d %d %h %h %h", at, kind, slot, n, k, b,
                  e, erase, locator, record));
    syn_job_valid <= 1'b1;
    syn_job_slot <= 2'(slot);
    syn_job_data <= record;
    $fdisplay(log_fd, "%0d SYNJOB %0d", cycle + 1, slot);
`else
    if ((job_valid && !job_ready) || job_queue.size() == 0) return;
    void'($sscanf(job_queue.pop_front(), "%d %s %d %d %d %d %d %h %h", at, kind, slot, n, k, b, e,
                  erase, locator));
    job_valid <= 1'b1;
    job_slot <= 2'(slot);
    job_n <= 7'(n);
    job_k <= 7'(k);
    job_b <= 8'(b);
    job_e <= 5'(e);
    job_erase <= erase;
    job_locator <= locator;
`endif
  endtask

  // SLOT WORDS
  logic [HFH_SYN_WORD_W-1:0] syn_mem[SYN_DEPTH];
  logic rd_q;
  int rd_addr_q;
  always_ff @(posedge clk) begin
    rd_q <= rd_valid && rst_n;
    rd_addr_q <= int'(rd_slot) * HFH_SYN_WORDS + int'(rd_word);
    if (rd_q) rd_data <= syn_mem[rd_addr_q];
    else rd_data <= {HFH_SYN_WORD_W / 32{$urandom}};
    if (rst_n && wr_valid) syn_mem[int'(wr_slot)*HFH_SYN_WORDS+int'(wr_word)] <= wr_data;
  end

  // LOGGING
  int finished = 0;
  longint last_activity = 0;
  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (job_valid && job_ready) $fdisplay(log_fd, "%0d TAKE %0d", cycle, job_slot);
      if (rd_valid) $fdisplay(log_fd, "%0d RD %0d %0d", cycle, rd_slot, rd_word);
      if (wr_valid) begin
        $fdisplay(log_fd, "%0d WR %0d %0d %0256h", cycle, wr_slot, wr_word, wr_data);
        last_activity <= cycle;
      end
      if (fail_valid) $fdisplay(log_fd, "%0d FAIL %0d %0d", cycle, fail_slot, fail_column);
      if (done_valid) begin
        $fdisplay(log_fd, "%0d DONE %0d", cycle, done_slot);
        finished <= finished + 1;
        last_activity <= cycle;
      end
    end
  end

  // MAIN
  initial begin
    if (!$value$plusargs("dir=%s", dir)) $fatal(1, "ERROR +dir= missing");
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("jobs=%d", jobs_expected));
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $readmemh({dir, "/syn.hex"}, syn_mem);
    load_events({dir, "/events.txt"});
    log_fd = $fopen({dir, "/log.txt"}, "w");
    if (log_fd == 0) $fatal(1, "ERROR cannot write log");

`ifndef KES_WITH_ERA
    job_valid = 1'b0;
`endif
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    forever begin
      @(posedge clk);
      abandon_valid <= 1'b0;
      clear <= 1'b0;
`ifndef KES_WITH_ERA
      if (job_valid && job_ready) job_valid <= 1'b0;
`endif
      apply_events(cycle + 1);
      offer_job();
      if (ev_next >= ev_count && job_queue.size() == 0 && !job_valid &&
          finished >= jobs_expected && kes_idle && cycle - last_activity > QUIET_END) begin
        $fdisplay(log_fd, "%0d END", cycle);
        $fclose(log_fd);
        log_fd = 0;
        $display("TB DONE at cycle %0d", cycle);
        $finish;
      end
      if (cycle >= max_cycles) begin
        $fdisplay(log_fd, "%0d TIMEOUT %0d of %0d jobs done", cycle, finished, jobs_expected);
        $fclose(log_fd);
        log_fd = 0;
        $display("TB DONE TIMEOUT at cycle %0d", cycle);
        $finish;
      end
    end
  end

  always_ff @(posedge clk) if (rst_n) cycle <= cycle + 1;

  // A failing bound assertion stops the run, so the log is flushed every cycle.
  always_ff @(posedge clk) if (log_fd != 0) $fflush(log_fd);

endmodule
