// Testbench of hfh_fec: plays line streams, models the hold store and the arbiter, and logs rebuilt words and packets.

module tb_fec;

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

  always #5 clk = ~clk;

  // DUT PORTS
  logic [L-1:0] beat_valid;
  logic [L*64-1:0] beat_data;
  logic [L*8-1:0] beat_keep;
  logic [L-1:0] beat_first;
  logic [L-1:0] beat_last;
  logic [L-1:0] hdr_valid;
  logic [L*3-1:0] hdr_kind;
  logic [L*6-1:0] hdr_channel;
  logic [L*80-1:0] hdr_session;
  logic [L*64-1:0] hdr_seq;
  logic [L*16-1:0] hdr_count;
  logic [L*11-1:0] hdr_plen;
  logic [L*3-1:0] hdr_poff;
  logic [L*64-1:0] hdr_time;
  logic [L*4-1:0] hdr_tag;
  logic [31:0] hdr_fec;
  logic [L-1:0] fc_valid;
  logic [L-1:0] fc_bad;
  logic [L*4-1:0] fc_tag;
  logic [63:0] chan_fec = '0;
  logic [HFH_CHANNELS*HFH_PROF_IDX_W-1:0] chan_prof = '0;
  logic [HFH_PROFILES*HFH_PROF_W-1:0] prof;
  logic [HFH_PROF_W-1:0] prof_mem[HFH_PROFILES];
  logic [63:0] csr_time;
  logic [7:0] fec_b = '0;
  logic [15:0] fec_settle = '0;
  logic [23:0] block_timeout = '0;
  logic chan_clear_valid = 1'b0;
  logic [5:0] chan_clear_channel = '0;
  logic hdr_out_valid;
  logic hdr_out_ready;
  logic [2:0] hdr_out_kind;
  logic [5:0] hdr_out_channel;
  logic [79:0] hdr_out_session;
  logic [63:0] hdr_out_seq;
  logic [15:0] hdr_out_count;
  logic [10:0] hdr_out_plen;
  logic [63:0] hdr_out_time;
  logic fbeat_valid;
  logic fbeat_ready;
  logic [63:0] fbeat_data;
  logic [7:0] fbeat_keep;
  logic fbeat_first;
  logic fbeat_last;
  logic sus_wr_valid;
  logic sus_wr_ready = 1'b1;
  logic [5:0] sus_wr_row;
  logic [63:0] sus_wr_data;
  logic sus_wr_last;
  logic sus_done_valid = 1'b0;
  logic [5:0] sus_done_row = '0;
  logic sus_free_valid;
  logic [5:0] sus_free_row;
  logic sus_rd_valid;
  logic sus_rd_ready;
  logic [5:0] sus_rd_row;
  logic [5:0] sus_rd_word;
  logic sus_rsp_valid;
  logic [255:0] sus_rsp_data;
  logic [63:0] fec_busy;
  logic fail_valid;
  logic [5:0] fail_channel;
  logic [HFH_FX_EV_N*3-1:0] fx_event;
  logic fec_idle;

  assign csr_time = 64'(cycle) * 64'd16 + 64'd5;

  hfh_fec u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .clear                 (clear),
      .quiesce               (1'b0),
      .rx_beat_valid         ({1'b0, beat_valid}),
      .rx_beat_data          ({64'd0, beat_data}),
      .rx_beat_keep          ({8'd0, beat_keep}),
      .rx_beat_first         ({1'b0, beat_first}),
      .rx_beat_last          ({1'b0, beat_last}),
      .rx_hdr_valid          ({1'b0, hdr_valid}),
      .rx_hdr_kind           ({3'd0, hdr_kind}),
      .rx_hdr_channel        ({6'd0, hdr_channel}),
      .rx_hdr_session        ({80'd0, hdr_session}),
      .rx_hdr_seq            ({64'd0, hdr_seq}),
      .rx_hdr_count          ({16'd0, hdr_count}),
      .rx_hdr_plen           ({11'd0, hdr_plen}),
      .rx_hdr_poff           ({3'd0, hdr_poff}),
      .rx_hdr_time           ({64'd0, hdr_time}),
      .rx_hdr_tag            ({4'd0, hdr_tag}),
      .rx_hdr_fec            ({32'd0, hdr_fec, 64'd0}),
      .rx_fc_valid           ({1'b0, fc_valid}),
      .rx_fc_bad             ({1'b0, fc_bad}),
      .rx_fc_tag             ({4'd0, fc_tag}),
      .csr_chan_fec          (chan_fec),
      .csr_chan_prof         (chan_prof),
      .csr_prof              (prof),
      .csr_time              (csr_time),
      .csr_fec_b             (fec_b),
      .csr_fec_settle        (fec_settle),
      .csr_block_timeout     (block_timeout),
      .arb_chan_clear_valid  (chan_clear_valid),
      .arb_chan_clear_channel(chan_clear_channel),
      .fix_hdr_valid         (hdr_out_valid),
      .fix_hdr_ready         (hdr_out_ready),
      .fix_hdr_kind          (hdr_out_kind),
      .fix_hdr_channel       (hdr_out_channel),
      .fix_hdr_session       (hdr_out_session),
      .fix_hdr_seq           (hdr_out_seq),
      .fix_hdr_count         (hdr_out_count),
      .fix_hdr_plen          (hdr_out_plen),
      .fix_hdr_time          (hdr_out_time),
      .fix_beat_valid        (fbeat_valid),
      .fix_beat_ready        (fbeat_ready),
      .fix_beat_data         (fbeat_data),
      .fix_beat_keep         (fbeat_keep),
      .fix_beat_first        (fbeat_first),
      .fix_beat_last         (fbeat_last),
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
      .sus_rd_valid          (sus_rd_valid),
      .sus_rd_ready          (sus_rd_ready),
      .sus_rd_row            (sus_rd_row),
      .sus_rd_word           (sus_rd_word),
      .sus_rsp_valid         (sus_rsp_valid),
      .sus_rsp_data          (sus_rsp_data),
      .fec_busy              (fec_busy),
      .fec_fail_valid        (fail_valid),
      .fec_fail_channel      (fail_channel),
      .fx_event              (fx_event),
      .fec_idle              (fec_idle)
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
    int line, first, last, bad, kind_code, channel, count, plen, poff, tag, keep;
    logic [79:0] session;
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
    logic [L*8-1:0] n_beat_keep = beat_keep;
    logic [L*80-1:0] n_hdr_session = hdr_session;
    logic [L*4-1:0] n_hdr_tag = hdr_tag;
    logic [L*64-1:0] n_hdr_time = hdr_time;
    logic [L*4-1:0] n_fc_tag = fc_tag;
    while (ev_next < ev_count && ev_cycle[ev_next] <= next_cycle) begin
      void'($sscanf(ev_line[ev_next], "%d %s", at, kind));
      if (at < next_cycle) $fatal(1, "ERROR event out of order: %s", ev_line[ev_next]);
      case (kind)
        "B": begin
          void'($sscanf(ev_line[ev_next], "%d %s %d %h %d %d %h", at, kind, line, word, first, last,
                        keep));
          n_beat_valid[line] = 1'b1;
          n_beat_keep[line*8+:8] = 8'(keep);
          n_beat_data[line*64+:64] = word;
          n_beat_first[line] = first[0];
          n_beat_last[line] = last[0];
        end
        "H": begin
          void'($sscanf(ev_line[ev_next], "%d %s %d %d %d %h %d %d %d %h %h %d", at, kind, line,
                        kind_code, channel, seq, count, plen, poff, fec, session, tag));
          n_hdr_valid[line] = 1'b1;
          n_hdr_session[line*80+:80] = session;
          n_hdr_tag[line*4+:4] = 4'(tag);
          n_hdr_time[line*64+:64] = 64'(next_cycle) * 64'd16 + 64'd5;
          n_hdr_kind[line*3+:3] = 3'(kind_code);
          n_hdr_channel[line*6+:6] = 6'(channel);
          n_hdr_seq[line*64+:64] = seq;
          n_hdr_count[line*16+:16] = 16'(count);
          n_hdr_plen[line*11+:11] = 11'(plen);
          n_hdr_poff[line*3+:3] = 3'(poff);
          if (line == 2) n_hdr_fec = fec;
        end
        "C": begin
          void'($sscanf(ev_line[ev_next], "%d %s %d %d %d", at, kind, line, bad, tag));
          n_fc_valid[line] = 1'b1;
          n_fc_bad[line] = bad[0];
          n_fc_tag[line*4+:4] = 4'(tag);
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
    beat_keep <= n_beat_keep;
    hdr_session <= n_hdr_session;
    hdr_tag <= n_hdr_tag;
    hdr_time <= n_hdr_time;
    fc_tag <= n_fc_tag;
  endtask

  // HOLD STORE MODEL
  // Suspect rows are stored as written and read back 3 cycles after each accepted read.
  logic [255:0] sus_mem[HFH_SUS_ROWS*HFH_SUS_WORDS];
  int sus_beat[HFH_SUS_ROWS];
  longint sus_due[$];
  int sus_done_rows[$];
  longint rsp_due[$];
  logic [255:0] rsp_word[$];
  always_ff @(posedge clk) begin
    sus_done_valid <= 1'b0;
    sus_rsp_valid <= 1'b0;
    sus_rsp_data <= {8{$urandom}};
    sus_rd_ready <= ($urandom_range(99) < 80);
    if (rst_n && sus_wr_valid && sus_wr_ready) begin
      sus_mem[int'(sus_wr_row)*HFH_SUS_WORDS+sus_beat[sus_wr_row]/4][64*(sus_beat[sus_wr_row]%4)+:64]
          <= sus_wr_data;
      sus_beat[sus_wr_row] <= sus_wr_last ? 0 : sus_beat[sus_wr_row] + 1;
      if (sus_wr_last) begin
        sus_due.push_back(cycle + 3);
        sus_done_rows.push_back(int'(sus_wr_row));
      end
    end
    if (sus_due.size() > 0 && sus_due[0] <= cycle + 1) begin
      void'(sus_due.pop_front());
      sus_done_valid <= 1'b1;
      sus_done_row <= 6'(sus_done_rows.pop_front());
    end
    if (rst_n && sus_rd_valid && sus_rd_ready) begin
      rsp_due.push_back(cycle + 3);
      rsp_word.push_back(sus_mem[int'(sus_rd_row)*HFH_SUS_WORDS+int'(sus_rd_word)]);
    end
    if (rsp_due.size() > 0 && rsp_due[0] <= cycle + 1) begin
      void'(rsp_due.pop_front());
      sus_rsp_valid <= 1'b1;
      sus_rsp_data <= rsp_word.pop_front();
    end
  end

  // ARBITER MODEL
  int hdr_pct = 100;
  int beat_pct = 100;
  always_ff @(posedge clk) begin
    hdr_out_ready <= ($urandom_range(99) < hdr_pct);
    fbeat_ready <= ($urandom_range(99) < beat_pct);
  end

  // LOGGING
  // The rebuilt words are taken from the observation port of hfh_fix inside hfh_fec.
`ifndef HFH_FEC_FIX
`define HFH_FEC_FIX u_dut.u_fix
`endif
`ifndef HFH_FEC_TOP
`define HFH_FEC_TOP u_dut
`endif
  int jobs_seen = 0;
  longint last_activity = 0;
  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (`HFH_FEC_TOP.syn_job_valid)
        $fdisplay(log_fd, "%0d JOB %0d %h", cycle, `HFH_FEC_TOP.syn_job_slot,
                  `HFH_FEC_TOP.syn_job_data);
      if (`HFH_FEC_FIX.fix_out_valid) begin
        $fdisplay(log_fd, "%0d OUT %0d %0d %0d %016h", cycle, `HFH_FEC_FIX.fix_out_slot,
                  `HFH_FEC_FIX.fix_out_pos, `HFH_FEC_FIX.fix_out_word,
                  `HFH_FEC_FIX.fix_out_data);
        last_activity <= cycle;
      end
      if (hdr_out_valid && hdr_out_ready) begin
        $fdisplay(log_fd, "%0d HDR %0d %0d %020h %016h %0d %0d %016h", cycle, hdr_out_kind,
                  hdr_out_channel, hdr_out_session, hdr_out_seq, hdr_out_count, hdr_out_plen,
                  hdr_out_time);
        jobs_seen <= jobs_seen + 1;
        last_activity <= cycle;
      end
      if (fbeat_valid && fbeat_ready) begin
        $fdisplay(log_fd, "%0d BEAT %016h %02h %0d %0d", cycle, fbeat_data, fbeat_keep, fbeat_first,
                  fbeat_last);
        last_activity <= cycle;
      end
      if (fail_valid) $fdisplay(log_fd, "%0d FAIL %0d", cycle, fail_channel);
      if (fx_event != '0) $fdisplay(log_fd, "%0d EVENT %h", cycle, fx_event);
    end
  end

  // MAIN
  initial begin
    if (!$value$plusargs("dir=%s", dir)) $fatal(1, "ERROR +dir= missing");
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("done_delay=%d", done_delay));
    void'($value$plusargs("min_cycles=%d", min_cycles));
    void'($value$plusargs("releases=%d", jobs_expected));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("settle=%d", settle));
    void'($value$plusargs("timeout=%d", timeout));
    void'($value$plusargs("fec_b=%d", fec_b_arg));
    void'($value$plusargs("chan_fec=%h", chan_fec_arg));
    void'($value$plusargs("hdr_pct=%d", hdr_pct));
    void'($value$plusargs("beat_pct=%d", beat_pct));
    $readmemh({dir, "/prof.hex"}, prof_mem);
    for (int p = 0; p < HFH_PROFILES; p++) prof[p*HFH_PROF_W+:HFH_PROF_W] = prof_mem[p];
    for (int r = 0; r < HFH_SUS_ROWS; r++) sus_beat[r] = 0;
    void'($urandom(seed));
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
    forever begin
      @(posedge clk);
      chan_clear_valid <= 1'b0;
      apply_events(cycle + 1);
      if (ev_next >= ev_count && jobs_seen >= jobs_expected && cycle >= min_cycles &&
          fec_idle && cycle - last_activity > QUIET_END) begin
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

  always_ff @(posedge clk) if (rst_n) cycle <= cycle + 1;

  // A failing bound assertion stops the run, so the log is flushed every cycle.
  always_ff @(posedge clk) if (log_fd != 0) $fflush(log_fd);

endmodule
