// Unit testbench of hfh_era: plays job records and logs weights, done pulses and locators.

module tb_era;

  `include "hfh_defs.vh"
  `include "hfh_fec_defs.vh"

  localparam int QUIET_END = 200;
  localparam int MAX_EVENTS = 4096;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic clear = 1'b0;
  longint cycle = 0;

  always #5 clk = ~clk;

  // DUT PORTS
  logic job_valid = 1'b0;
  logic [1:0] job_slot = '0;
  logic [HFH_FEC_JOB_W-1:0] job_data = '0;
  logic wgt_valid;
  logic [1:0] wgt_slot;
  logic [5:0] wgt_pos;
  logic [127:0] wgt_data;
  logic done_valid;
  logic [1:0] done_slot;
  logic kes_valid;
  logic kes_ready = 1'b0;
  logic [1:0] kes_slot;
  logic [6:0] kes_n;
  logic [6:0] kes_k;
  logic [7:0] kes_b;
  logic [4:0] kes_e;
  logic [63:0] kes_erase;
  logic [127:0] kes_locator;
  logic era_idle;

  hfh_era u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .clear            (clear),
      .syn_job_valid    (job_valid),
      .syn_job_slot     (job_slot),
      .syn_job_data     (job_data),
      .era_fix_wgt_valid(wgt_valid),
      .era_fix_wgt_slot (wgt_slot),
      .era_fix_wgt_pos  (wgt_pos),
      .era_fix_wgt_data (wgt_data),
      .era_fix_done_valid(done_valid),
      .era_fix_done_slot(done_slot),
      .era_kes_valid    (kes_valid),
      .kes_era_ready    (kes_ready),
      .era_kes_slot     (kes_slot),
      .era_kes_n        (kes_n),
      .era_kes_k        (kes_k),
      .era_kes_b        (kes_b),
      .era_kes_e        (kes_e),
      .era_kes_erase    (kes_erase),
      .era_kes_locator  (kes_locator),
      .era_idle         (era_idle)
  );

  // SETTINGS
  string dir;
  int kes_pct = 100;
  int max_cycles = 100000;
  int jobs_expected = 0;
  int seed = 1;
  int log_fd;

  // EVENTS
  longint ev_cycle[MAX_EVENTS];
  string ev_line[MAX_EVENTS];
  int ev_count = 0;
  int ev_next = 0;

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
    logic [HFH_FEC_JOB_W-1:0] record;
    bit taken = 1'b0;
    while (ev_next < ev_count && ev_cycle[ev_next] <= next_cycle) begin
      void'($sscanf(ev_line[ev_next], "%d %s", at, kind));
      if (at < next_cycle) $fatal(1, "ERROR event out of order: %s", ev_line[ev_next]);
      case (kind)
        "JOB": begin
          void'($sscanf(ev_line[ev_next], "%d %s %d %h", at, kind, slot, record));
          if (taken) $fatal(1, "ERROR two jobs in cycle %0d", next_cycle);
          taken = 1'b1;
          job_valid <= 1'b1;
          job_slot <= 2'(slot);
          job_data <= record;
          $fdisplay(log_fd, "%0d JOB %0d", next_cycle, slot);
        end
        "CLEAR": begin
          clear <= 1'b1;
          $fdisplay(log_fd, "%0d CLEAR", next_cycle);
        end
        default: $fatal(1, "ERROR unknown event: %s", ev_line[ev_next]);
      endcase
      ev_next++;
    end
  endtask

  // HFH_KES MODEL
  always_ff @(posedge clk) kes_ready <= ($urandom_range(99) < kes_pct);

  // LOGGING
  int finished = 0;
  longint last_activity = 0;
  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (wgt_valid) begin
        $fdisplay(log_fd, "%0d WGT %0d %0d %032h", cycle, wgt_slot, wgt_pos, wgt_data);
        last_activity <= cycle;
      end
      if (done_valid) begin
        $fdisplay(log_fd, "%0d DONE %0d", cycle, done_slot);
        last_activity <= cycle;
      end
      finished <= finished + int'(done_valid) + int'(kes_valid && kes_ready);
      if (kes_valid) $fdisplay(log_fd, "%0d KESV %0d %0d %016h %032h", cycle, kes_slot, kes_e,
                               kes_erase, kes_locator);
      if (kes_valid && kes_ready) begin
        $fdisplay(log_fd, "%0d KES %0d %0d %0d %0d %0d %016h %032h", cycle, kes_slot, kes_n, kes_k,
                  kes_b, kes_e, kes_erase, kes_locator);
        last_activity <= cycle;
      end
    end
  end

  // MAIN
  initial begin
    if (!$value$plusargs("dir=%s", dir)) $fatal(1, "ERROR +dir= missing");
    void'($value$plusargs("kes_pct=%d", kes_pct));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("jobs=%d", jobs_expected));
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    load_events({dir, "/events.txt"});
    log_fd = $fopen({dir, "/log.txt"}, "w");
    if (log_fd == 0) $fatal(1, "ERROR cannot write log");

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    forever begin
      @(posedge clk);
      job_valid <= 1'b0;
      clear <= 1'b0;
      apply_events(cycle + 1);
      if (ev_next >= ev_count && finished >= jobs_expected && era_idle &&
          cycle - last_activity > QUIET_END) begin
        $fdisplay(log_fd, "%0d END", cycle);
        $fclose(log_fd);
        log_fd = 0;
        $display("TB DONE at cycle %0d", cycle);
        $finish;
      end
      if (cycle >= max_cycles) begin
        $fdisplay(log_fd, "%0d TIMEOUT %0d of %0d jobs finished", cycle, finished, jobs_expected);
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
