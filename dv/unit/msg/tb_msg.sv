// Unit testbench of hfh_msg: plays the stimulus files of one test and logs every transfer.

module tb_msg;

  `include "hfh_defs.vh"

  localparam int N = HFH_LANES;
  localparam int QUIET_END = 3000;  // cycles without output before the run ends

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic clear = 1'b0;
  logic quiesce = 1'b0;

  always #5 clk = ~clk;

  // DUT PORTS
  logic [N-1:0] beat_valid;
  logic [N-1:0][63:0] beat_data;
  logic [N-1:0][7:0] beat_keep;
  logic [N-1:0] beat_first;
  logic [N-1:0] beat_last;
  logic fix_ready;
  logic hold_ready;

  logic [N-1:0] dec_valid;
  logic [N-1:0][1:0] dec_action;
  logic [N-1:0][5:0] dec_channel;
  logic [N-1:0][63:0] dec_seq;
  logic [N-1:0][15:0] dec_skip;
  logic [N-1:0][15:0] dec_count;
  logic [N-1:0][10:0] dec_plen;
  logic [N-1:0][2:0] dec_poff;
  logic [N-1:0][7:0] dec_moff;
  logic [N-1:0][3:0] dec_lenfmt;
  logic [N-1:0][3:0] dec_seqw;
  logic [N-1:0][63:0] dec_time;
  logic [N-1:0][2:0] dec_flags;
  logic [N-1:0] dec_epoch;

  logic [N-1:0] chk_valid;
  logic [N-1:0] chk_bad;
  logic [N-1:0][5:0] chk_channel;
  logic [N-1:0][63:0] chk_first;
  logic [N-1:0][63:0] chk_end;
  logic [N-1:0][63:0] chk_time;

  logic chan_clear_valid = 1'b0;
  logic [5:0] chan_clear_channel = '0;

  logic [63:0] m_tdata;
  logic [7:0] m_tkeep;
  logic m_tlast;
  logic [2:0] m_tid;
  logic [HFH_OUT_USER_W-1:0] m_tuser;
  logic m_tvalid;
  logic m_tready;
  logic [N-1:0] done_valid;
  logic [N*6-1:0] done_channel;
  logic msg_idle;
  logic [HFH_AM_EV_N*HFH_EV_CNT_W-1:0] msg_event;
  logic [N-1:0] admit_valid;
  logic [N-1:0] admit_divert;
  logic [N*16-1:0] admit_index;
  logic [N*6-1:0] admit_channel;
  logic [N-1:0] admit_follow;

  hfh_msg u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .clear                 (clear),
      .quiesce               (quiesce),
      .rx_beat_valid         (beat_valid[3:0]),
      .rx_beat_data          (beat_data[3:0]),
      .rx_beat_keep          (beat_keep[3:0]),
      .rx_beat_first         (beat_first[3:0]),
      .rx_beat_last          (beat_last[3:0]),
      .arb_dec_valid         (dec_valid[3:0]),
      .arb_dec_action        (dec_action[3:0]),
      .arb_dec_channel       (dec_channel[3:0]),
      .arb_dec_seq           (dec_seq[3:0]),
      .arb_dec_skip          (dec_skip[3:0]),
      .arb_dec_count         (dec_count[3:0]),
      .arb_dec_plen          (dec_plen[3:0]),
      .arb_dec_poff          (dec_poff[3:0]),
      .arb_dec_moff          (dec_moff[3:0]),
      .arb_dec_lenfmt        (dec_lenfmt[3:0]),
      .arb_dec_seqw          (dec_seqw[3:0]),
      .arb_dec_time          (dec_time[3:0]),
      .arb_dec_flags         (dec_flags[3:0]),
      .arb_dec_epoch         (dec_epoch[3:0]),
      .arb_chk_valid         (chk_valid[3:0]),
      .arb_chk_bad           (chk_bad[3:0]),
      .arb_chk_channel       (chk_channel[3:0]),
      .arb_chk_first         (chk_first[3:0]),
      .arb_chk_end           (chk_end[3:0]),
      .arb_chk_time          (chk_time[3:0]),
      .arb_chan_clear_valid  (chan_clear_valid),
      .arb_chan_clear_channel(chan_clear_channel),
      .fix_beat_valid        (beat_valid[4]),
      .fix_beat_ready        (fix_ready),
      .fix_beat_data         (beat_data[4]),
      .fix_beat_keep         (beat_keep[4]),
      .fix_beat_first        (beat_first[4]),
      .fix_beat_last         (beat_last[4]),
      .fix_dec_valid         (dec_valid[4]),
      .fix_dec_action        (dec_action[4]),
      .fix_dec_channel       (dec_channel[4]),
      .fix_dec_seq           (dec_seq[4]),
      .fix_dec_skip          (dec_skip[4]),
      .fix_dec_count         (dec_count[4]),
      .fix_dec_plen          (dec_plen[4]),
      .fix_dec_poff          (dec_poff[4]),
      .fix_dec_moff          (dec_moff[4]),
      .fix_dec_lenfmt        (dec_lenfmt[4]),
      .fix_dec_seqw          (dec_seqw[4]),
      .fix_dec_time          (dec_time[4]),
      .fix_dec_flags         (dec_flags[4]),
      .fix_chk_valid         (chk_valid[4]),
      .fix_chk_bad           (chk_bad[4]),
      .fix_chk_channel       (chk_channel[4]),
      .fix_chk_first         (chk_first[4]),
      .fix_chk_end           (chk_end[4]),
      .fix_chk_time          (chk_time[4]),
      .hold_beat_valid       (beat_valid[5]),
      .hold_beat_ready       (hold_ready),
      .hold_beat_data        (beat_data[5]),
      .hold_beat_keep        (beat_keep[5]),
      .hold_beat_first       (beat_first[5]),
      .hold_beat_last        (beat_last[5]),
      .hold_dec_valid        (dec_valid[5]),
      .hold_dec_action       (dec_action[5]),
      .hold_dec_channel      (dec_channel[5]),
      .hold_dec_seq          (dec_seq[5]),
      .hold_dec_skip         (dec_skip[5]),
      .hold_dec_count        (dec_count[5]),
      .hold_dec_plen         (dec_plen[5]),
      .hold_dec_poff         (dec_poff[5]),
      .hold_dec_moff         (dec_moff[5]),
      .hold_dec_lenfmt       (dec_lenfmt[5]),
      .hold_dec_seqw         (dec_seqw[5]),
      .hold_dec_time         (dec_time[5]),
      .hold_dec_flags        (dec_flags[5]),
      .hold_chk_valid        (chk_valid[5]),
      .hold_chk_bad          (chk_bad[5]),
      .hold_chk_channel      (chk_channel[5]),
      .hold_chk_first        (chk_first[5]),
      .hold_chk_end          (chk_end[5]),
      .hold_chk_time         (chk_time[5]),
      .m_tdata               (m_tdata),
      .m_tkeep               (m_tkeep),
      .m_tlast               (m_tlast),
      .m_tid                 (m_tid),
      .m_tuser               (m_tuser),
      .m_tvalid              (m_tvalid),
      .m_tready              (m_tready),
      .msg_done_valid        (done_valid),
      .msg_done_channel      (done_channel),
      .msg_idle              (msg_idle),
      .msg_event             (msg_event),
      .msg_admit_valid       (admit_valid),
      .msg_admit_divert      (admit_divert),
      .msg_admit_index       (admit_index),
      .msg_admit_follow      (admit_follow),
      .msg_admit_channel     (admit_channel)
  );

  // STIMULUS
  typedef struct {
    int          phase;
    longint      cycle;
    logic [63:0] data;
    logic        first;
    logic        last;
    logic [7:0]  keep;
  } beat_t;

  typedef struct {
    int          phase;
    int          kind;
    longint      cycle;
    longint      after;
    logic [63:0] f[13];
  } ctrl_t;

  beat_t beats[N][$];
  ctrl_t ctrls[N][$];
  longint handshakes[N];

  int ready_pct = 100;
  longint max_cycles = 200000;
  longint quiesce_at = 0;
  longint reset_at = 0;
  longint stall_start[$];
  longint stall_end[$];
  longint clear_phase[$];
  longint clear_cycle[$];
  longint clear_chan[$];
  string dir;

  task automatic load();
    int fd;
    int code;
    string key;
    longint value;
    longint a;
    longint b;
    for (int l = 0; l < N; l++) begin
      fd = $fopen($sformatf("%s/beats%0d.txt", dir, l), "r");
      if (fd == 0) $fatal(1, "cannot open beats%0d.txt", l);
      while (!$feof(
          fd
      )) begin
        beat_t item;
        code = $fscanf(
            fd,
            "%d %h %h %d %d %h\n",
            item.phase,
            item.cycle,
            item.data,
            item.first,
            item.last,
            item.keep
        );
        if (code == 6) beats[l].push_back(item);
        else if (code > 0) $fatal(1, "bad line in beats%0d.txt", l);
      end
      $fclose(fd);
      fd = $fopen($sformatf("%s/ctrl%0d.txt", dir, l), "r");
      if (fd == 0) $fatal(1, "cannot open ctrl%0d.txt", l);
      while (!$feof(
          fd
      )) begin
        ctrl_t item;
        code = $fscanf(
            fd,
            "%d %d %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h\n",
            item.phase,
            item.kind,
            item.cycle,
            item.after,
            item.f[0],
            item.f[1],
            item.f[2],
            item.f[3],
            item.f[4],
            item.f[5],
            item.f[6],
            item.f[7],
            item.f[8],
            item.f[9],
            item.f[10],
            item.f[11],
            item.f[12]
        );
        if (code == 17) ctrls[l].push_back(item);
        else if (code > 0) $fatal(1, "bad line in ctrl%0d.txt", l);
      end
      $fclose(fd);
    end
    fd = $fopen($sformatf("%s/config.txt", dir), "r");
    if (fd == 0) $fatal(1, "cannot open config.txt");
    while (!$feof(
        fd
    )) begin
      code = $fscanf(fd, "%s", key);
      if (code != 1) break;
      if (key == "stall") begin
        code = $fscanf(fd, "%d %d\n", a, b);
        stall_start.push_back(a);
        stall_end.push_back(b);
      end else if (key == "chan_clear") begin
        code = $fscanf(fd, "%d %d %d\n", a, b, value);
        clear_phase.push_back(a);
        clear_cycle.push_back(b);
        clear_chan.push_back(value);
      end else begin
        code = $fscanf(fd, "%d\n", value);
        case (key)
          "ready_pct": ready_pct = int'(value);
          "max_cycles": max_cycles = value;
          "quiesce_at": quiesce_at = value;
          "reset_at": reset_at = value;
          default: ;
        endcase
      end
    end
    $fclose(fd);
  endtask

  // LOGS
  int f_out;
  int f_in;
  int f_done;
  int f_admit;
  int f_ctrl;
  int f_status;
  longint cycle = 0;
  longint last_activity = 0;
  longint phase_base = -1;  // first cycle of phase 1, once known
  longint idle_cycle = -1;
  longint event_total[2][HFH_AM_EV_N];
  string fail_reason = "";

  function automatic bit in_stall(longint c);
    for (int i = 0; i < stall_start.size(); i++) begin
      if (c >= stall_start[i] && c < stall_end[i]) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic longint due(int phase, longint at);
    if (phase == 0) return at;
    if (phase_base < 0) return 64'h7fff_ffff_ffff_ffff;
    return phase_base + at;
  endfunction

  function automatic bit drained();
    for (int l = 0; l < N; l++) begin
      if (beats[l].size() != 0 || ctrls[l].size() != 0) return 1'b0;
    end
    return clear_cycle.size() == 0;
  endfunction

  // Drop what is left of phase 0 when the datapath is reset.
  task automatic drop_phase0();
    for (int l = 0; l < N; l++) begin
      while (beats[l].size() != 0 && beats[l][0].phase == 0) begin
        void'(beats[l].pop_front());
        handshakes[l]++;
      end
      while (ctrls[l].size() != 0 && ctrls[l][0].phase == 0) void'(ctrls[l].pop_front());
    end
  endtask

  // DRIVE AND MONITOR
  // Everything below runs at the clock edge that ends cycle `cycle`: it logs that cycle's
  // transfers, then sets the inputs of the next cycle with nonblocking assignments.
  bit phase_dropped = 1'b0;
  longint clear_left = 0;
  longint reset_left = 0;
  int wait_idle = 0;

  always @(posedge clk) begin
    longint next;
    bit issued_dec[N];
    bit issued_chk[N];
    int phase_now;
    phase_now = (phase_base >= 0 && cycle >= phase_base) ? 1 : 0;

    // Output transfers
    if (rst_n && m_tvalid && m_tready) begin
      $fwrite(f_out, "%0d %0d %02x %0d %035x %016x\n", cycle, m_tid, m_tkeep, m_tlast, m_tuser,
              m_tdata);
      last_activity = cycle;
    end
    for (int l = 0; l < N; l++) begin
      if (rst_n && done_valid[l]) begin
        $fwrite(f_done, "%0d %0d %0d %0d\n", cycle, l, done_channel[l*6+:6], phase_now);
      end
      if (rst_n && admit_valid[l]) begin
        $fwrite(f_admit, "%0d %0d %0d %0d %0d %0d %0d\n", cycle, l, admit_divert[l],
                admit_index[l*16+:16], admit_channel[l*6+:6], admit_follow[l], phase_now);
      end
      if (rst_n && beat_valid[l] && (l < 4 || (l == 4 ? fix_ready : hold_ready))) begin
        $fwrite(f_in, "%0d %0d %0d\n", cycle, l, handshakes[l]);
        handshakes[l]++;
        void'(beats[l].pop_front());
      end
      if (rst_n && dec_valid[l]) $fwrite(f_ctrl, "%0d %0d 0 %0d\n", cycle, l, phase_now);
      if (rst_n && chk_valid[l]) $fwrite(f_ctrl, "%0d %0d 1 %0d\n", cycle, l, phase_now);
    end
    if (rst_n) begin
      for (int e = 0; e < HFH_AM_EV_N; e++) begin
        event_total[phase_now][e] += msg_event[e*HFH_EV_CNT_W+:HFH_EV_CNT_W];
      end
    end
    if (quiesce && msg_idle && idle_cycle < 0) idle_cycle = cycle;

    next = cycle + 1;
    cycle <= next;

    // Datapath reset sequence: quiesce, wait for idle, clear for 16 cycles
    if (quiesce_at != 0 && next == quiesce_at) quiesce <= 1'b1;
    if (quiesce && !clear && msg_idle && clear_left == 0 && phase_base < 0) begin
      if (wait_idle == 2) begin
        clear <= 1'b1;
        clear_left = 16;
        drop_phase0();
        $fwrite(f_out, "R %0d\n", next);
      end
      wait_idle++;
    end
    if (clear && clear_left > 0) begin
      clear_left--;
      if (clear_left == 0) begin
        clear   <= 1'b0;
        quiesce <= 1'b0;
        phase_base = next;
      end
    end

    // Hardware reset: released after four cycles, and again in mid traffic when asked
    if (next == 4) begin
      rst_n <= 1'b1;
    end else if (reset_at != 0 && next == reset_at) begin
      rst_n <= 1'b0;
      reset_left = 5;
      drop_phase0();
      $fwrite(f_out, "R %0d\n", next);
    end else if (!rst_n && reset_left > 0) begin
      reset_left--;
      if (reset_left == 0) begin
        rst_n <= 1'b1;
        phase_base = next;
      end
    end

    // Beats
    for (int l = 0; l < N; l++) begin
      beat_valid[l] <= 1'b0;
      if (beats[l].size() != 0 && due(
              beats[l][0].phase, beats[l][0].cycle
          ) <= next && !(reset_left != 0)) begin
        beat_valid[l] <= 1'b1;
        beat_data[l]  <= beats[l][0].data;
        beat_keep[l]  <= beats[l][0].keep;
        beat_first[l] <= beats[l][0].first;
        beat_last[l]  <= beats[l][0].last;
        if (l < 4 && due(beats[l][0].phase, beats[l][0].cycle) < next) begin
          fail_reason = $sformatf("lane %0d beat late at cycle %0d", l, next);
        end
      end
    end

    // Decisions and check results
    for (int l = 0; l < N; l++) begin
      dec_valid[l] <= 1'b0;
      chk_valid[l] <= 1'b0;
      issued_dec[l] = 1'b0;
      issued_chk[l] = 1'b0;
      while (ctrls[l].size() != 0 && reset_left == 0) begin
        ctrl_t item;
        item = ctrls[l][0];
        if (due(item.phase, item.cycle) > next || handshakes[l] < item.after) break;
        if (item.kind == 0 && !issued_dec[l]) begin
          dec_valid[l]   <= 1'b1;
          dec_action[l]  <= item.f[0][1:0];
          dec_channel[l] <= item.f[1][5:0];
          dec_seq[l]     <= item.f[2];
          dec_skip[l]    <= item.f[3][15:0];
          dec_count[l]   <= item.f[4][15:0];
          dec_plen[l]    <= item.f[5][10:0];
          dec_poff[l]    <= item.f[6][2:0];
          dec_moff[l]    <= item.f[7][7:0];
          dec_lenfmt[l]  <= item.f[8][3:0];
          dec_seqw[l]    <= item.f[9][3:0];
          dec_time[l]    <= item.f[10];
          dec_flags[l]   <= item.f[11][2:0];
          dec_epoch[l]   <= item.f[12][0];
          issued_dec[l] = 1'b1;
        end else if (item.kind == 1 && !issued_chk[l]) begin
          chk_valid[l]   <= 1'b1;
          chk_bad[l]     <= item.f[0][0];
          chk_channel[l] <= item.f[1][5:0];
          chk_first[l]   <= item.f[2];
          chk_end[l]     <= item.f[3];
          chk_time[l]    <= item.f[4];
          issued_chk[l] = 1'b1;
        end else begin
          break;
        end
        void'(ctrls[l].pop_front());
      end
    end

    // Channel reset completions
    chan_clear_valid <= 1'b0;
    if (clear_cycle.size() != 0 && due(int'(clear_phase[0]), clear_cycle[0]) <= next) begin
      chan_clear_valid   <= 1'b1;
      chan_clear_channel <= clear_chan[0][5:0];
      void'(clear_phase.pop_front());
      void'(clear_cycle.pop_front());
      void'(clear_chan.pop_front());
    end

    // Sink
    m_tready <= !in_stall(next) && ($urandom_range(99) < ready_pct);

    // End of run
    if (next >= max_cycles) begin
      fail_reason = $sformatf("watchdog at cycle %0d", next);
      finish_run();
    end
    if (drained() && !m_tvalid && next > last_activity + QUIET_END &&
        (quiesce_at == 0 || phase_base >= 0)) begin
      finish_run();
    end
  end

  task automatic finish_run();
    if (quiesce_at != 0 && idle_cycle < 0 && fail_reason == "") begin
      fail_reason = "msg_idle never rose under quiesce";
    end
    for (int p = 0; p < 2; p++) begin
      $fwrite(f_status, "events %0d", p);
      for (int e = 0; e < HFH_AM_EV_N; e++) $fwrite(f_status, " %0d", event_total[p][e]);
      $fwrite(f_status, "\n");
    end
    $fwrite(f_status, "idle %0d\n", idle_cycle);
    $fwrite(f_status, "phase_base %0d\n", phase_base);
    $fwrite(f_status, "quiesce_at %0d\n", quiesce_at);
    if (fail_reason == "") $fwrite(f_status, "status PASS\n");
    else $fwrite(f_status, "status FAIL %s\n", fail_reason);
    $fclose(f_out);
    $fclose(f_in);
    $fclose(f_done);
    $fclose(f_admit);
    $fclose(f_ctrl);
    $fclose(f_status);
    $display("TB DONE %s", fail_reason == "" ? "PASS" : fail_reason);
    $finish;
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("dir=%s", dir)) $fatal(1, "missing +dir");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    load();
    f_out = $fopen($sformatf("%s/out.txt", dir), "w");
    f_in = $fopen($sformatf("%s/in.txt", dir), "w");
    f_done = $fopen($sformatf("%s/done.txt", dir), "w");
    f_admit = $fopen($sformatf("%s/admit.txt", dir), "w");
    f_ctrl = $fopen($sformatf("%s/ctrl_log.txt", dir), "w");
    f_status = $fopen($sformatf("%s/status.txt", dir), "w");
    for (int l = 0; l < N; l++) handshakes[l] = 0;
    for (int p = 0; p < 2; p++) for (int e = 0; e < HFH_AM_EV_N; e++) event_total[p][e] = 0;
    beat_valid = '0;
    dec_valid  = '0;
    chk_valid  = '0;
    m_tready   = 1'b0;
  end

endmodule
