// Unit testbench of hfh_syn: plays line streams, reads every job's slot back and logs rows and events.

module tb_syn;

  `include "hfh_defs.vh"
  `include "hfh_fec_defs.vh"

  localparam int L = 3;
  localparam int QUIET_END = 1000;
  localparam int MAX_EVENTS = 65536;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic clear = 1'b0;
  longint cycle = 0;
  bit started = 1'b0;
  int reset_left = 0;

  always #5 clk = ~clk;

  // DUT PORTS
  logic [L-1:0] beat_valid;
  logic [L*64-1:0] beat_data;
  logic [L-1:0] beat_first;
  logic [L-1:0] beat_last;
  logic [L-1:0] hdr_valid;
  logic [L*3-1:0] hdr_kind;
  logic [L*6-1:0] hdr_channel;
  logic [L*64-1:0] hdr_seq;
  logic [L*16-1:0] hdr_count;
  logic [L*11-1:0] hdr_plen;
  logic [L*3-1:0] hdr_poff;
  logic [31:0] hdr_fec;
  logic [L-1:0] fc_valid;
  logic [L-1:0] fc_bad;
  logic [63:0] chan_fec = '0;
  logic [7:0] fec_b = '0;
  logic [15:0] fec_settle = '0;
  logic [23:0] block_timeout = '0;
  logic chan_clear_valid = 1'b0;
  logic [5:0] chan_clear_channel = '0;
  logic job_valid;
  logic [1:0] job_slot;
  logic [HFH_FEC_JOB_W-1:0] job_data;
  logic [HFH_SLOTS*64-1:0] fix_skip;
  logic fail_valid;
  logic [5:0] fail_channel;
  logic done_valid = 1'b0;
  logic [1:0] done_slot = '0;
  logic fix_rd_valid = 1'b0;
  logic [1:0] fix_rd_slot = '0;
  logic [7:0] fix_rd_word = '0;
  logic [HFH_SYN_WORD_W-1:0] fix_rd_data;
  logic [HFH_SYN_WORD_W-1:0] kes_rd_data;
  logic sus_wr_valid;
  logic sus_wr_ready = 1'b1;
  logic [5:0] sus_wr_row;
  logic [63:0] sus_wr_data;
  logic sus_wr_last;
  logic sus_done_valid = 1'b0;
  logic [5:0] sus_done_row = '0;
  logic sus_free_valid;
  logic [5:0] sus_free_row;
  logic [63:0] fec_busy;
  logic [HFH_FX_EV_N*3-1:0] syn_event;

  hfh_syn u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .clear                 (clear),
      .rx_beat_valid         (beat_valid),
      .rx_beat_data          (beat_data),
      .rx_beat_first         (beat_first),
      .rx_beat_last          (beat_last),
      .rx_hdr_valid          (hdr_valid),
      .rx_hdr_kind           (hdr_kind),
      .rx_hdr_channel        (hdr_channel),
      .rx_hdr_seq            (hdr_seq),
      .rx_hdr_count          (hdr_count),
      .rx_hdr_plen           (hdr_plen),
      .rx_hdr_poff           (hdr_poff),
      .rx_hdr_fec            (hdr_fec),
      .rx_fc_valid           (fc_valid),
      .rx_fc_bad             (fc_bad),
      .csr_chan_fec          (chan_fec),
      .csr_fec_b             (fec_b),
      .csr_fec_settle        (fec_settle),
      .csr_block_timeout     (block_timeout),
      .arb_chan_clear_valid  (chan_clear_valid),
      .arb_chan_clear_channel(chan_clear_channel),
      .syn_job_valid         (job_valid),
      .syn_job_slot          (job_slot),
      .syn_job_data          (job_data),
      .syn_fix_skip          (fix_skip),
      .syn_fail_valid        (fail_valid),
      .syn_fail_channel      (fail_channel),
      .fix_slot_done_valid   (done_valid),
      .fix_slot_done_slot    (done_slot),
      .fix_syn_rd_valid      (fix_rd_valid),
      .fix_syn_rd_slot       (fix_rd_slot),
      .fix_syn_rd_word       (fix_rd_word),
      .syn_fix_rd_data       (fix_rd_data),
      .kes_syn_rd_valid      (1'b0),
      .kes_syn_rd_slot       (2'd0),
      .kes_syn_rd_word       (8'd0),
      .syn_kes_rd_data       (kes_rd_data),
      .kes_syn_wr_valid      (1'b0),
      .kes_syn_wr_slot       (2'd0),
      .kes_syn_wr_word       (8'd0),
      .kes_syn_wr_data       ('0),
      .sus_wr_valid          (sus_wr_valid),
      .sus_wr_ready          (sus_wr_ready),
      .sus_wr_row            (sus_wr_row),
      .sus_wr_data           (sus_wr_data),
      .sus_wr_last           (sus_wr_last),
      .sus_done_valid        (sus_done_valid),
      .sus_done_row          (sus_done_row),
      .sus_done_ok           (1'b1),
      .sus_free_valid        (sus_free_valid),
      .sus_free_row          (sus_free_row),
      .fec_busy              (fec_busy),
      .syn_event             (syn_event)
  );

  // SETTINGS
  string dir;
  int max_cycles = 400000;
  int min_cycles = 0;
  int done_delay = 300;
  int jobs_expected = 0;
  int seed = 1;
  int log_fd;
  int settle = 1024;
  int timeout = 65536;
  int fec_b_arg = 0;
  logic [63:0] chan_fec_arg = '1;
  bit hold[int];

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
      if (ev_count >= MAX_EVENTS) $fatal(1, "ERROR too many events");
      ev_cycle[ev_count] = at;
      ev_line[ev_count] = line;
      ev_count++;
    end
    $fclose(fd);
  endtask

  task automatic apply_events(longint next_cycle);
    longint at;
    string kind;
    int line, first, last, bad, kind_code, channel, count, plen, poff;
    logic [63:0] word;
    logic [63:0] seq;
    logic [31:0] fec;
    // Each cycle's events are gathered in blocking copies and driven as whole vectors, because
    // the simulator drops all but the last of several nonblocking writes to variable bit-selects.
    logic [L-1:0] n_beat_valid = '0;
    logic [L*64-1:0] n_beat_data = beat_data;
    logic [L-1:0] n_beat_first = beat_first;
    logic [L-1:0] n_beat_last = beat_last;
    logic [L-1:0] n_hdr_valid = '0;
    logic [L*3-1:0] n_hdr_kind = hdr_kind;
    logic [L*6-1:0] n_hdr_channel = hdr_channel;
    logic [L*64-1:0] n_hdr_seq = hdr_seq;
    logic [L*16-1:0] n_hdr_count = hdr_count;
    logic [L*11-1:0] n_hdr_plen = hdr_plen;
    logic [L*3-1:0] n_hdr_poff = hdr_poff;
    logic [31:0] n_hdr_fec = hdr_fec;
    logic [L-1:0] n_fc_valid = '0;
    logic [L-1:0] n_fc_bad = fc_bad;
    while (ev_next < ev_count && ev_cycle[ev_next] <= next_cycle) begin
      void'($sscanf(ev_line[ev_next], "%d %s", at, kind));
      if (at < next_cycle) $fatal(1, "ERROR event out of order: %s", ev_line[ev_next]);
      case (kind)
        "B": begin
          void'($sscanf(ev_line[ev_next], "%d %s %d %h %d %d", at, kind, line, word, first, last));
          n_beat_valid[line] = 1'b1;
          n_beat_data[line*64+:64] = word;
          n_beat_first[line] = first[0];
          n_beat_last[line] = last[0];
        end
        "H": begin
          void'($sscanf(ev_line[ev_next], "%d %s %d %d %d %h %d %d %d %h", at, kind, line,
                        kind_code, channel, seq, count, plen, poff, fec));
          n_hdr_valid[line] = 1'b1;
          n_hdr_kind[line*3+:3] = 3'(kind_code);
          n_hdr_channel[line*6+:6] = 6'(channel);
          n_hdr_seq[line*64+:64] = seq;
          n_hdr_count[line*16+:16] = 16'(count);
          n_hdr_plen[line*11+:11] = 11'(plen);
          n_hdr_poff[line*3+:3] = 3'(poff);
          if (line == 2) n_hdr_fec = fec;
        end
        "C": begin
          void'($sscanf(ev_line[ev_next], "%d %s %d %d", at, kind, line, bad));
          n_fc_valid[line] = 1'b1;
          n_fc_bad[line] = bad[0];
        end
        "CLEAR": clear <= 1'b1;
        "RESET": begin
          void'($sscanf(ev_line[ev_next], "%d %s %d", at, kind, reset_left));
          rst_n <= 1'b0;
        end
        "CHCLEAR": begin
          void'($sscanf(ev_line[ev_next], "%d %s %d", at, kind, channel));
          chan_clear_valid <= 1'b1;
          chan_clear_channel <= 6'(channel);
        end
        default: $fatal(1, "ERROR unknown event: %s", ev_line[ev_next]);
      endcase
      ev_next++;
    end
    beat_valid <= n_beat_valid;
    beat_data <= n_beat_data;
    beat_first <= n_beat_first;
    beat_last <= n_beat_last;
    hdr_valid <= n_hdr_valid;
    hdr_kind <= n_hdr_kind;
    hdr_channel <= n_hdr_channel;
    hdr_seq <= n_hdr_seq;
    hdr_count <= n_hdr_count;
    hdr_plen <= n_hdr_plen;
    hdr_poff <= n_hdr_poff;
    hdr_fec <= n_hdr_fec;
    fc_valid <= n_fc_valid;
    fc_bad <= n_fc_bad;
  endtask

  // HFH_FIX MODEL
  // Each job's slot is read back word by word after done_delay cycles, then released unless
  // the test keeps it.
  longint read_at[$];
  int read_slot[$];
  bit read_release[$];
  int read_word = -1;
  int reading_slot = 0;
  bit reading_release = 1'b0;
  logic [1:0] rd_slot_q1, rd_slot_q2;
  logic [7:0] rd_word_q1, rd_word_q2;
  logic rd_q1 = 1'b0, rd_q2 = 1'b0;

  always_ff @(posedge clk) begin
    rd_q1 <= fix_rd_valid;
    rd_q2 <= rd_q1;
    rd_slot_q1 <= fix_rd_slot;
    rd_slot_q2 <= rd_slot_q1;
    rd_word_q1 <= fix_rd_word;
    rd_word_q2 <= rd_word_q1;
    if (rst_n && rd_q2)
      $fdisplay(log_fd, "%0d RDW %0d %0d %0256h", cycle, rd_slot_q2, rd_word_q2, fix_rd_data);
  end

  // SUSPECT STORE MODEL
  longint sus_due[$];
  int sus_row[$];
  always_ff @(posedge clk) begin
    sus_done_valid <= 1'b0;
    if (rst_n && sus_wr_valid && sus_wr_ready) begin
      $fdisplay(log_fd, "%0d SUS %0d %016h %0d", cycle, sus_wr_row, sus_wr_data, sus_wr_last);
      if (sus_wr_last) begin
        sus_due.push_back(cycle + 3);
        sus_row.push_back(int'(sus_wr_row));
      end
    end
    if (sus_due.size() > 0 && sus_due[0] <= cycle + 1) begin
      void'(sus_due.pop_front());
      sus_done_valid <= 1'b1;
      sus_done_row <= 6'(sus_row.pop_front());
    end
  end

  // LOGGING
  int jobs_seen = 0;
  longint last_activity = 0;
  logic [HFH_SLOTS*64-1:0] skip_q = '0;
  logic [63:0] busy_q = '0;
  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (job_valid) begin
        $fdisplay(log_fd, "%0d JOB %0d %h", cycle, job_slot, job_data);
        jobs_seen <= jobs_seen + 1;
        last_activity <= cycle;
      end
      if (fix_skip != skip_q) $fdisplay(log_fd, "%0d SKIP %h", cycle, fix_skip);
      if (fec_busy != busy_q) $fdisplay(log_fd, "%0d BUSY %h", cycle, fec_busy);
      if (fail_valid) $fdisplay(log_fd, "%0d FAIL %0d", cycle, fail_channel);
      if (syn_event != '0) $fdisplay(log_fd, "%0d EVENT %h", cycle, syn_event);
      if (sus_free_valid) $fdisplay(log_fd, "%0d SUSFREE %0d", cycle, sus_free_row);
      if (done_valid) $fdisplay(log_fd, "%0d DONE %0d", cycle, done_slot);
      skip_q <= fix_skip;
      busy_q <= fec_busy;
    end
  end

  task automatic fix_model();
    int channel, number;
    done_valid <= 1'b0;
    fix_rd_valid <= 1'b0;
    if (job_valid) begin
      channel = int'(job_data[HFH_JOB_CHANNEL+:6]);
      number = int'(job_data[HFH_JOB_BLOCK+:8]);
      read_at.push_back(cycle + done_delay);
      read_slot.push_back(int'(job_slot));
      read_release.push_back(!hold.exists(channel * 256 + number));
    end
    if (read_word < 0 && read_at.size() > 0 && read_at[0] <= cycle) begin
      void'(read_at.pop_front());
      reading_slot = read_slot.pop_front();
      reading_release = read_release.pop_front();
      read_word = 0;
    end
    if (read_word >= 0) begin
      if (read_word < HFH_SYN_WORDS) begin
        fix_rd_valid <= 1'b1;
        fix_rd_slot <= 2'(reading_slot);
        fix_rd_word <= 8'(read_word);
        read_word++;
      end else if (read_word < HFH_SYN_WORDS + 4) begin
        read_word++;
      end else begin
        if (reading_release) begin
          done_valid <= 1'b1;
          done_slot <= 2'(reading_slot);
        end
        read_word = -1;
      end
    end
  endtask

  // MAIN
  initial begin
    int fd;
    int channel, number;
    if (!$value$plusargs("dir=%s", dir)) $fatal(1, "ERROR +dir= missing");
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("done_delay=%d", done_delay));
    void'($value$plusargs("min_cycles=%d", min_cycles));
    void'($value$plusargs("jobs=%d", jobs_expected));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("settle=%d", settle));
    void'($value$plusargs("timeout=%d", timeout));
    void'($value$plusargs("fec_b=%d", fec_b_arg));
    void'($value$plusargs("chan_fec=%h", chan_fec_arg));
    void'($urandom(seed));
    fd = $fopen({dir, "/hold.txt"}, "r");
    if (fd != 0) begin
      while ($fscanf(fd, "%d %d", channel, number) == 2) hold[channel*256+number] = 1'b1;
      $fclose(fd);
    end
    load_events({dir, "/events.txt"});
    log_fd = $fopen({dir, "/log.txt"}, "w");
    if (log_fd == 0) $fatal(1, "ERROR cannot write log");
    chan_fec = chan_fec_arg;
    fec_b = 8'(fec_b_arg);
    fec_settle = 16'(settle);
    block_timeout = 24'(timeout);
    beat_valid = '0;
    hdr_valid = '0;
    fc_valid = '0;
    hdr_fec = '0;

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    started <= 1'b1;
    forever begin
      @(posedge clk);
      chan_clear_valid <= 1'b0;
      clear <= 1'b0;
      if (reset_left > 0) begin
        reset_left--;
        if (reset_left == 0) rst_n <= 1'b1;
      end
      apply_events(cycle + 1);
      fix_model();
      if (ev_next >= ev_count && jobs_seen >= jobs_expected && read_word < 0 && cycle >= min_cycles &&
          read_at.size() == 0 && cycle - last_activity > QUIET_END) begin
        $fdisplay(log_fd, "%0d END", cycle);
        $fclose(log_fd);
        log_fd = 0;
        $display("TB DONE at cycle %0d", cycle);
        $finish;
      end
      if (cycle >= max_cycles) begin
        $fdisplay(log_fd, "%0d TIMEOUT %0d of %0d jobs", cycle, jobs_seen, jobs_expected);
        $fclose(log_fd);
        log_fd = 0;
        $display("TB DONE TIMEOUT at cycle %0d", cycle);
        $finish;
      end
    end
  end

  // The cycle count runs on through a reset in mid-test, so event times stay absolute.
  always_ff @(posedge clk) if (rst_n || started) cycle <= cycle + 1;

  // A failing bound assertion stops the run, so the log is flushed every cycle.
  always_ff @(posedge clk) if (log_fd != 0) $fflush(log_fd);

endmodule
