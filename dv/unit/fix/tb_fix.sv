// Unit testbench of hfh_fix: plays the job, weight and decode events of one test and logs every output.

module tb_fix;

  `include "hfh_defs.vh"
  `include "hfh_fec_defs.vh"

  localparam int SLOTS = HFH_SLOTS;
  localparam int SYN_BANKS = 2 * SLOTS;
  localparam int SYN_DEPTH = SYN_BANKS * HFH_SYN_WORDS;
  localparam int SUS_DEPTH = HFH_SUS_ROWS * HFH_SUS_WORDS;
  localparam int QUIET_END = 400;
  localparam int MAX_EVENTS = 4096;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic clear = 1'b0;
  logic quiesce = 1'b0;
  longint cycle = 0;

  always #5 clk = ~clk;

  // DUT PORTS
  logic [HFH_CHANNELS*HFH_PROF_IDX_W-1:0] chan_prof = '0;
  logic [HFH_PROFILES*HFH_PROF_W-1:0] prof;
  logic [63:0] csr_time;
  logic chan_clear_valid = 1'b0;
  logic [5:0] chan_clear_channel = '0;

  logic job_valid = 1'b0;
  logic [1:0] job_slot = '0;
  logic [HFH_FEC_JOB_W-1:0] job_data = '0;
  logic [SLOTS*64-1:0] fix_skip = '0;
  logic done_valid;
  logic [1:0] done_slot;

  logic syn_rd_valid;
  logic [1:0] syn_rd_slot;
  logic [7:0] syn_rd_word;
  logic [HFH_SYN_WORD_W-1:0] syn_rd_data = '0;

  logic wgt_valid = 1'b0;
  logic [1:0] wgt_slot = '0;
  logic [5:0] wgt_pos = '0;
  logic [127:0] wgt_data = '0;
  logic wdone_valid = 1'b0;
  logic [1:0] wdone_slot = '0;
  logic kfail_valid = 1'b0;
  logic [1:0] kfail_slot = '0;
  logic [10:0] kfail_column = '0;
  logic kdone_valid = 1'b0;
  logic [1:0] kdone_slot = '0;
  logic abandon_valid;
  logic [1:0] abandon_slot;
  logic syn_fail_valid = 1'b0;
  logic [5:0] syn_fail_channel = '0;

  logic sus_rd_valid;
  logic sus_rd_ready;
  logic [5:0] sus_rd_row;
  logic [5:0] sus_rd_word;
  logic sus_rsp_valid;
  logic [255:0] sus_rsp_data;

  logic hdr_valid;
  logic hdr_ready;
  logic [2:0] hdr_kind;
  logic [5:0] hdr_channel;
  logic [79:0] hdr_session;
  logic [63:0] hdr_seq;
  logic [15:0] hdr_count;
  logic [10:0] hdr_plen;
  logic [63:0] hdr_time;
  logic beat_valid;
  logic beat_ready;
  logic [63:0] beat_data;
  logic [7:0] beat_keep;
  logic beat_first;
  logic beat_last;
  logic fail_valid;
  logic [5:0] fail_channel;
  logic [HFH_FX_EV_N*3-1:0] fix_event;
  logic fix_idle;
  logic out_valid;
  logic [1:0] out_slot;
  logic [5:0] out_pos;
  logic [7:0] out_word;
  logic [63:0] out_data;

  assign csr_time = 64'(cycle) * 64'd16 + 64'd5;

  hfh_fix u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .clear                 (clear),
      .quiesce               (quiesce),
      .csr_chan_prof         (chan_prof),
      .csr_prof              (prof),
      .csr_time              (csr_time),
      .arb_chan_clear_valid  (chan_clear_valid),
      .arb_chan_clear_channel(chan_clear_channel),
      .syn_job_valid         (job_valid),
      .syn_job_slot          (job_slot),
      .syn_job_data          (job_data),
      .syn_fix_skip          (fix_skip),
      .fix_slot_done_valid   (done_valid),
      .fix_slot_done_slot    (done_slot),
      .fix_syn_rd_valid      (syn_rd_valid),
      .fix_syn_rd_slot       (syn_rd_slot),
      .fix_syn_rd_word       (syn_rd_word),
      .syn_fix_rd_data       (syn_rd_data),
      .era_fix_wgt_valid     (wgt_valid),
      .era_fix_wgt_slot      (wgt_slot),
      .era_fix_wgt_pos       (wgt_pos),
      .era_fix_wgt_data      (wgt_data),
      .era_fix_done_valid    (wdone_valid),
      .era_fix_done_slot     (wdone_slot),
      .kes_fix_fail_valid    (kfail_valid),
      .kes_fix_fail_slot     (kfail_slot),
      .kes_fix_fail_column   (kfail_column),
      .kes_fix_done_valid    (kdone_valid),
      .kes_fix_done_slot     (kdone_slot),
      .fix_kes_abandon_valid (abandon_valid),
      .fix_kes_abandon_slot  (abandon_slot),
      .syn_fail_valid        (syn_fail_valid),
      .syn_fail_channel      (syn_fail_channel),
      .sus_rd_valid          (sus_rd_valid),
      .sus_rd_ready          (sus_rd_ready),
      .sus_rd_row            (sus_rd_row),
      .sus_rd_word           (sus_rd_word),
      .sus_rsp_valid         (sus_rsp_valid),
      .sus_rsp_data          (sus_rsp_data),
      .fix_hdr_valid         (hdr_valid),
      .fix_hdr_ready         (hdr_ready),
      .fix_hdr_kind          (hdr_kind),
      .fix_hdr_channel       (hdr_channel),
      .fix_hdr_session       (hdr_session),
      .fix_hdr_seq           (hdr_seq),
      .fix_hdr_count         (hdr_count),
      .fix_hdr_plen          (hdr_plen),
      .fix_hdr_time          (hdr_time),
      .fix_beat_valid        (beat_valid),
      .fix_beat_ready        (beat_ready),
      .fix_beat_data         (beat_data),
      .fix_beat_keep         (beat_keep),
      .fix_beat_first        (beat_first),
      .fix_beat_last         (beat_last),
      .fec_fail_valid        (fail_valid),
      .fec_fail_channel      (fail_channel),
      .fix_event             (fix_event),
      .fix_idle              (fix_idle),
      .fix_out_valid         (out_valid),
      .fix_out_slot          (out_slot),
      .fix_out_pos           (out_pos),
      .fix_out_word          (out_word),
      .fix_out_data          (out_data)
  );

  // MEMORIES
  logic [HFH_SYN_WORD_W-1:0] syn_mem[SYN_DEPTH];
  logic [255:0] sus_mem[SUS_DEPTH];
  logic [HFH_PROF_W-1:0] prof_mem[HFH_PROFILES];

  // SETTINGS
  string dir;
  int hdr_pct = 100;
  int beat_pct = 100;
  int sus_pct = 100;
  int sus_lat = 3;
  int max_cycles = 200000;
  int jobs_expected = 0;
  int seed = 1;
  int log_fd;

  // EVENTS
  longint ev_cycle[MAX_EVENTS];
  string ev_kind[MAX_EVENTS];
  string ev_line[MAX_EVENTS];
  int ev_count = 0;
  int ev_next = 0;
  longint ev_offset = 0;
  int wait_slot = -1;
  int wait_count = 0;
  int done_per_slot[SLOTS] = '{default: 0};
  int bank_of[SLOTS];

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
      ev_kind[ev_count] = kind;
      ev_line[ev_count] = line;
      ev_count++;
    end
    $fclose(fd);
  endtask

  // Events of cycle c are driven after edge c - 1 so the design samples them at edge c. A
  // WAITDONE event stops the list until the slot has finished that many jobs, and every later
  // event moves by the time waited.
  task automatic apply_events(longint next_cycle);
    longint at;
    string kind;
    int slot, pos, column, value;
    logic [HFH_FEC_JOB_W-1:0] record;
    logic [127:0] weights;
    logic [SLOTS*64-1:0] skip = fix_skip;
    if (wait_slot >= 0) begin
      if (done_per_slot[wait_slot] < wait_count) begin
        ev_offset++;
        return;
      end
      wait_slot = -1;
    end
    while (ev_next < ev_count && ev_cycle[ev_next] + ev_offset <= next_cycle && wait_slot < 0) begin
      if (ev_cycle[ev_next] + ev_offset < next_cycle)
        $fatal(1, "ERROR event out of order: %s", ev_line[ev_next]);
      case (ev_kind[ev_next])
        "JOB": begin
          void'($sscanf(ev_line[ev_next], "%d %s %d %h", at, kind, slot, record));
          job_valid <= 1'b1;
          job_slot <= 2'(slot);
          job_data <= record;
          $fdisplay(log_fd, "%0d EVSLOT JOB %0d", next_cycle, slot);
        end
        "WGT": begin
          void'($sscanf(ev_line[ev_next], "%d %s %d %d %h", at, kind, slot, pos, weights));
          wgt_valid <= 1'b1;
          wgt_slot <= 2'(slot);
          wgt_pos <= 6'(pos);
          wgt_data <= weights;
          $fdisplay(log_fd, "%0d EVSLOT WGT %0d %0d", next_cycle, slot, pos);
        end
        "WDONE": begin
          void'($sscanf(ev_line[ev_next], "%d %s %d", at, kind, slot));
          wdone_valid <= 1'b1;
          wdone_slot <= 2'(slot);
        end
        "KFAIL": begin
          void'($sscanf(ev_line[ev_next], "%d %s %d %d", at, kind, slot, column));
          kfail_valid <= 1'b1;
          kfail_slot <= 2'(slot);
          kfail_column <= 11'(column);
        end
        "KDONE": begin
          void'($sscanf(ev_line[ev_next], "%d %s %d", at, kind, slot));
          kdone_valid <= 1'b1;
          kdone_slot <= 2'(slot);
        end
        "SKIP": begin
          void'($sscanf(ev_line[ev_next], "%d %s %d %d %d", at, kind, slot, pos, value));
          skip[slot*64+pos] = value[0];
        end
        "CHCLEAR": begin
          void'($sscanf(ev_line[ev_next], "%d %s %d", at, kind, value));
          chan_clear_valid <= 1'b1;
          chan_clear_channel <= 6'(value);
        end
        "SYNFAIL": begin
          void'($sscanf(ev_line[ev_next], "%d %s %d", at, kind, value));
          syn_fail_valid <= 1'b1;
          syn_fail_channel <= 6'(value);
        end
        "CLEAR": begin
          clear <= 1'b1;
        end
        "SYNBANK": begin
          void'($sscanf(ev_line[ev_next], "%d %s %d %d", at, kind, slot, value));
          bank_of[slot] = value;
        end
        "WAITDONE": begin
          void'($sscanf(ev_line[ev_next], "%d %s %d %d", at, kind, slot, value));
          wait_slot = slot;
          wait_count = value;
        end
        "QUIESCE": begin
          void'($sscanf(ev_line[ev_next], "%d %s %d", at, kind, value));
          quiesce <= value[0];
        end
        default: $fatal(1, "ERROR unknown event: %s", ev_line[ev_next]);
      endcase
      $fdisplay(log_fd, "%0d EV %s", next_cycle, ev_kind[ev_next]);
      ev_next++;
    end
    fix_skip <= skip;
  endtask

  // SYNDROME READ MODEL
  logic syn_rd_q;
  int syn_addr_q;
  always_ff @(posedge clk) begin
    syn_rd_q <= syn_rd_valid && rst_n;
    syn_addr_q <= bank_of[int'(syn_rd_slot)] * HFH_SYN_WORDS + int'(syn_rd_word);
    if (syn_rd_q) syn_rd_data <= syn_mem[syn_addr_q];
    else syn_rd_data <= {HFH_SYN_WORD_W / 32{$urandom}};
  end

  // SUSPECT READ MODEL
  longint sus_due[$];
  logic [255:0] sus_word[$];
  always_ff @(posedge clk) begin
    sus_rsp_valid <= 1'b0;
    sus_rsp_data <= {8{$urandom}};
    if (rst_n && sus_rd_valid && sus_rd_ready) begin
      if (int'(sus_rd_word) >= HFH_SUS_WORDS) $fatal(1, "ERROR suspect word %0d", sus_rd_word);
      sus_due.push_back(cycle + longint'(sus_lat));
      sus_word.push_back(sus_mem[int'(sus_rd_row)*HFH_SUS_WORDS+int'(sus_rd_word)]);
      $fdisplay(log_fd, "%0d SUSRD %0d %0d", cycle, sus_rd_row, sus_rd_word);
    end
    if (sus_due.size() > 0 && sus_due[0] <= cycle + 1) begin
      void'(sus_due.pop_front());
      sus_rsp_valid <= 1'b1;
      sus_rsp_data <= sus_word.pop_front();
    end
    sus_rd_ready <= ($urandom_range(99) < sus_pct);
  end

  // ARBITER AND LANE MODEL
  always_ff @(posedge clk) begin
    hdr_ready <= ($urandom_range(99) < hdr_pct);
    beat_ready <= ($urandom_range(99) < beat_pct);
  end

  // LOGGING
  int slot_done_count = 0;
  longint last_activity = 0;
  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (out_valid) begin
        $fdisplay(log_fd, "%0d OUT %0d %0d %0d %016h", cycle, out_slot, out_pos, out_word, out_data);
        last_activity <= cycle;
      end
      if (syn_rd_valid) $fdisplay(log_fd, "%0d SYNRD %0d %0d", cycle, syn_rd_slot, syn_rd_word);
      if (hdr_valid && hdr_ready) begin
        $fdisplay(log_fd, "%0d HDR %0d %0d %020h %016h %0d %0d %016h", cycle, hdr_kind, hdr_channel,
                  hdr_session, hdr_seq, hdr_count, hdr_plen, hdr_time);
        last_activity <= cycle;
      end
      if (beat_valid && beat_ready) begin
        $fdisplay(log_fd, "%0d BEAT %016h %02h %0d %0d", cycle, beat_data, beat_keep, beat_first,
                  beat_last);
        last_activity <= cycle;
      end
      if (fail_valid) $fdisplay(log_fd, "%0d FAIL %0d", cycle, fail_channel);
      if (abandon_valid) $fdisplay(log_fd, "%0d ABANDON %0d", cycle, abandon_slot);
      if (done_valid) begin
        $fdisplay(log_fd, "%0d DONE %0d", cycle, done_slot);
        slot_done_count <= slot_done_count + 1;
        done_per_slot[int'(done_slot)]++;
        last_activity <= cycle;
      end
      if (fix_event != '0) $fdisplay(log_fd, "%0d EVENT %h", cycle, fix_event);
    end
  end

  // MAIN
  initial begin
    if (!$value$plusargs("dir=%s", dir)) $fatal(1, "ERROR +dir= missing");
    void'($value$plusargs("hdr_pct=%d", hdr_pct));
    void'($value$plusargs("beat_pct=%d", beat_pct));
    void'($value$plusargs("sus_pct=%d", sus_pct));
    void'($value$plusargs("sus_lat=%d", sus_lat));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("jobs=%d", jobs_expected));
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    if (sus_lat < 1) sus_lat = 1;
    for (int s = 0; s < SLOTS; s++) bank_of[s] = s;

    $readmemh({dir, "/syn.hex"}, syn_mem);
    $readmemh({dir, "/sus.hex"}, sus_mem);
    $readmemh({dir, "/prof.hex"}, prof_mem);
    for (int p = 0; p < HFH_PROFILES; p++) prof[p*HFH_PROF_W+:HFH_PROF_W] = prof_mem[p];
    load_events({dir, "/events.txt"});
    log_fd = $fopen({dir, "/log.txt"}, "w");
    if (log_fd == 0) $fatal(1, "ERROR cannot write log");

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    forever begin
      @(posedge clk);
      job_valid <= 1'b0;
      wgt_valid <= 1'b0;
      wdone_valid <= 1'b0;
      kfail_valid <= 1'b0;
      kdone_valid <= 1'b0;
      chan_clear_valid <= 1'b0;
      syn_fail_valid <= 1'b0;
      clear <= 1'b0;
      apply_events(cycle + 1);
      if (ev_next >= ev_count && wait_slot < 0 && slot_done_count >= jobs_expected && fix_idle &&
          cycle - last_activity > QUIET_END) begin
        $fdisplay(log_fd, "%0d END", cycle);
        $fclose(log_fd);
        log_fd = 0;
        $display("TB DONE at cycle %0d", cycle);
        $finish;
      end
      if (cycle >= max_cycles) begin
        $fdisplay(log_fd, "%0d TIMEOUT %0d of %0d jobs done", cycle, slot_done_count, jobs_expected);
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
