// Designer smoke test of hfh_fix with models of hfh_syn, hfh_era, hfh_kes and the hold store.

module tb_fix_smoke;

  `include "hfh_defs.vh"
  `include "hfh_fec_defs.vh"

  localparam int SLOTS = HFH_SLOTS;
  localparam int WORDS = HFH_SYN_WORDS;
  localparam int SUS_WORDS = HFH_SUS_WORDS;
  localparam int MAX_EVENTS = 4096;
  localparam int MAX_PACKETS = 256;
  localparam int TIMEOUT = 40000;
  localparam int EV_W = HFH_FX_EV_N * HFH_EV_CNT_W;

  localparam int EV_JOB = 0;
  localparam int EV_WGT = 1;
  localparam int EV_ERA_DONE = 2;
  localparam int EV_KES_FAIL = 3;
  localparam int EV_KES_DONE = 4;
  localparam int EV_SKIP = 5;
  localparam int EV_CHAN_CLEAR = 6;
  localparam int EV_QUIESCE = 7;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic clear = 1'b0;
  logic quiesce = 1'b0;
  always #1 clk = ~clk;

  // DUT PORTS
  logic [HFH_CHANNELS*HFH_PROF_IDX_W-1:0] csr_chan_prof;
  logic [HFH_PROFILES*HFH_PROF_W-1:0] csr_prof;
  logic [HFH_TS_W-1:0] csr_time;
  logic arb_chan_clear_valid;
  logic [HFH_CH_W-1:0] arb_chan_clear_channel;
  logic syn_job_valid;
  logic [HFH_SLOT_W-1:0] syn_job_slot;
  logic [HFH_FEC_JOB_W-1:0] syn_job_data;
  logic [SLOTS*HFH_FEC_POSITIONS-1:0] syn_fix_skip;
  logic fix_slot_done_valid;
  logic [HFH_SLOT_W-1:0] fix_slot_done_slot;
  logic fix_syn_rd_valid;
  logic [HFH_SLOT_W-1:0] fix_syn_rd_slot;
  logic [HFH_SYN_WORD_IDX_W-1:0] fix_syn_rd_word;
  logic [HFH_SYN_WORD_W-1:0] syn_fix_rd_data;
  logic era_fix_wgt_valid;
  logic [HFH_SLOT_W-1:0] era_fix_wgt_slot;
  logic [HFH_FEC_POS_W-1:0] era_fix_wgt_pos;
  logic [HFH_FEC_WGT_W-1:0] era_fix_wgt_data;
  logic era_fix_done_valid;
  logic [HFH_SLOT_W-1:0] era_fix_done_slot;
  logic kes_fix_fail_valid;
  logic [HFH_SLOT_W-1:0] kes_fix_fail_slot;
  logic [HFH_FEC_COL_W-1:0] kes_fix_fail_column;
  logic kes_fix_done_valid;
  logic [HFH_SLOT_W-1:0] kes_fix_done_slot;
  logic fix_kes_abandon_valid;
  logic [HFH_SLOT_W-1:0] fix_kes_abandon_slot;
  logic syn_fail_valid;
  logic [HFH_CH_W-1:0] syn_fail_channel;
  logic sus_rd_valid;
  logic sus_rd_ready;
  logic [HFH_SUS_ROW_W-1:0] sus_rd_row;
  logic [HFH_SUS_WORD_IDX_W-1:0] sus_rd_word;
  logic sus_rsp_valid;
  logic [HFH_HOLD_WORD_W-1:0] sus_rsp_data;
  logic fix_hdr_valid;
  logic fix_hdr_ready;
  logic [HFH_KIND_W-1:0] fix_hdr_kind;
  logic [HFH_CH_W-1:0] fix_hdr_channel;
  logic [HFH_SESS_W-1:0] fix_hdr_session;
  logic [HFH_SEQ_W-1:0] fix_hdr_seq;
  logic [HFH_CNT_W-1:0] fix_hdr_count;
  logic [HFH_PLEN_W-1:0] fix_hdr_plen;
  logic [HFH_TS_W-1:0] fix_hdr_time;
  logic fix_beat_valid;
  logic fix_beat_ready;
  logic [HFH_DATA_W-1:0] fix_beat_data;
  logic [HFH_KEEP_W-1:0] fix_beat_keep;
  logic fix_beat_first;
  logic fix_beat_last;
  logic fec_fail_valid;
  logic [HFH_CH_W-1:0] fec_fail_channel;
  logic [EV_W-1:0] fix_event;
  logic fix_idle;
  logic fix_out_valid;
  logic [HFH_SLOT_W-1:0] fix_out_slot;
  logic [HFH_FEC_POS_W-1:0] fix_out_pos;
  logic [HFH_SYN_WORD_IDX_W-1:0] fix_out_word;
  logic [HFH_DATA_W-1:0] fix_out_data;

  hfh_fix dut (.*);

  // PROFILE
  // Sequence at offset 0 (8 bytes, big endian), count at 8 (2 bytes), messages from 10.
  function automatic logic [HFH_PROF_W-1:0] profile();
    logic [HFH_PROF_W-1:0] p = '0;
    p[HFH_PF_SESS_W+:4]  = 4'd0;
    p[HFH_PF_SEQ_OFF+:8] = 8'd0;
    p[HFH_PF_SEQ_W+:4]   = 4'd8;
    p[HFH_PF_CNT_OFF+:8] = 8'd8;
    p[HFH_PF_CNT_W+:2]   = 2'd2;
    p[HFH_PF_MSG_OFF+:8] = 8'd10;
    p[HFH_PF_LEN_W+:2]   = 2'd2;
    return p;
  endfunction

  // STIMULUS FILES
  string dir;
  string res_file;
  int seed;
  bit verbose;
  int errors = 0;
  int cyc = 0;

  logic [HFH_SYN_WORD_W-1:0] syn_mem[SLOTS*WORDS];
  logic [HFH_HOLD_WORD_W-1:0] sus_mem[HFH_SUS_ROWS*SUS_WORDS];

  int ev_cycle[MAX_EVENTS];
  int ev_kind[MAX_EVENTS];
  int ev_slot[MAX_EVENTS];
  int ev_arg[MAX_EVENTS];
  logic [511:0] ev_value[MAX_EVENTS];
  int ev_count = 0;
  int ev_next = 0;

  int exp_channel[MAX_PACKETS];
  longint unsigned exp_seq[MAX_PACKETS];
  int exp_count[MAX_PACKETS];
  int exp_len[MAX_PACKETS];
  byte unsigned exp_bytes[MAX_PACKETS][1472];
  bit exp_optional[MAX_PACKETS];
  bit exp_hdr_seen[MAX_PACKETS];
  bit exp_data_seen[MAX_PACKETS];
  int exp_n = 0;
  int fail_expected[HFH_CHANNELS];
  int abandon_expected[SLOTS];
  int abandon_seen[SLOTS];
  int fail_seen[HFH_CHANNELS];

  task automatic load_files();
    int fd;
    int code;
    int optional;
    string hex;
    syn_mem = '{default: '0};
    sus_mem = '{default: '0};
    $readmemh({dir, "/syn.hex"}, syn_mem);
    $readmemh({dir, "/sus.hex"}, sus_mem);
    fd = $fopen({dir, "/events.txt"}, "r");
    if (fd == 0) $fatal(1, "ERROR cannot open events.txt");
    while (!$feof(
        fd
    )) begin
      code = $fscanf(
          fd,
          "%d %d %d %d %h\n",
          ev_cycle[ev_count],
          ev_kind[ev_count],
          ev_slot[ev_count],
          ev_arg[ev_count],
          ev_value[ev_count]
      );
      if (code == 5) ev_count++;
    end
    $fclose(fd);
    fd = $fopen({dir, "/expect.txt"}, "r");
    if (fd == 0) $fatal(1, "ERROR cannot open expect.txt");
    while (!$feof(
        fd
    )) begin
      code = $fscanf(
          fd,
          "%d %d %d %d %s %d\n",
          exp_channel[exp_n],
          exp_seq[exp_n],
          exp_count[exp_n],
          exp_len[exp_n],
          hex,
          optional
      );
      exp_optional[exp_n] = optional != 0;
      if (code == 6) begin
        for (int i = 0; i < exp_len[exp_n]; i++) begin
          exp_bytes[exp_n][i] = byte'(hex.substr(2 * i, 2 * i + 1).atohex());
        end
        exp_n++;
      end
    end
    $fclose(fd);
    fd = $fopen({dir, "/fails.txt"}, "r");
    if (fd == 0) $fatal(1, "ERROR cannot open fails.txt");
    while (!$feof(
        fd
    )) begin
      int channel;
      code = $fscanf(fd, "%d\n", channel);
      if (code == 1) fail_expected[channel]++;
    end
    $fclose(fd);
    fd = $fopen({dir, "/abandons.txt"}, "r");
    if (fd == 0) $fatal(1, "ERROR cannot open abandons.txt");
    while (!$feof(
        fd
    )) begin
      int slot;
      code = $fscanf(fd, "%d\n", slot);
      if (code == 1) abandon_expected[slot]++;
    end
    $fclose(fd);
    $display("loaded %0d events, %0d packets", ev_count, exp_n);
  endtask

  // SYNDROME STORE MODEL
  logic [HFH_SYN_WORD_W-1:0] syn_q1;
  always @(posedge clk) begin
    if (fix_syn_rd_valid) syn_q1 <= syn_mem[int'(fix_syn_rd_slot)*WORDS+int'(fix_syn_rd_word)];
    else syn_q1 <= 'x;
    syn_fix_rd_data <= syn_q1;
  end

  // SUSPECT READ MODEL
  // In-order responses after a random delay, with a random ready.
  int sus_q_time[$];
  int sus_q_addr[$];
  int sus_last_time = 0;

  always @(posedge clk) begin
    sus_rsp_valid <= 1'b0;
    if (sus_q_time.size() > 0 && sus_q_time[0] <= cyc) begin
      sus_rsp_valid <= 1'b1;
      sus_rsp_data  <= sus_mem[sus_q_addr[0]];
      void'(sus_q_time.pop_front());
      void'(sus_q_addr.pop_front());
    end
    if (sus_rd_valid && sus_rd_ready) begin
      int when;
      when = cyc + 1 + $urandom_range(0, 5);
      if (when <= sus_last_time) when = sus_last_time + 1;
      sus_last_time = when;
      sus_q_time.push_back(when);
      sus_q_addr.push_back(int'(sus_rd_row) * SUS_WORDS + int'(sus_rd_word));
    end
    sus_rd_ready   <= ($urandom_range(0, 9) < 7);
    fix_hdr_ready  <= ($urandom_range(0, 9) < 5);
    fix_beat_ready <= ($urandom_range(0, 9) < 8);
  end

  // EVENTS
  bit job_open[SLOTS];
  bit quiesce_request = 1'b0;
  int headers_taken = 0;
  int payloads_taken = 0;
  int job_wgt_cycle[SLOTS];
  bit job_first_out[SLOTS];
  int latency_max = 0;

  always @(posedge clk) begin
    bit used_job, used_wgt, used_era, used_fail, used_kes, used_clear;
    syn_job_valid <= 1'b0;
    era_fix_wgt_valid <= 1'b0;
    era_fix_done_valid <= 1'b0;
    kes_fix_fail_valid <= 1'b0;
    kes_fix_done_valid <= 1'b0;
    arb_chan_clear_valid <= 1'b0;
    used_job   = 0;
    used_wgt   = 0;
    used_era   = 0;
    used_fail  = 0;
    used_kes   = 0;
    used_clear = 0;
    while (rst_n && ev_next < ev_count && ev_cycle[ev_next] <= cyc) begin
      int s;
      s = ev_slot[ev_next];
      if (verbose)
        $display(
            "cycle %0d: event %0d slot %0d arg %0d", cyc, ev_kind[ev_next], s, ev_arg[ev_next]
        );
      case (ev_kind[ev_next])
        EV_JOB: begin
          if (used_job) break;
          used_job = 1;
          syn_job_valid <= 1'b1;
          syn_job_slot  <= s[HFH_SLOT_W-1:0];
          syn_job_data  <= ev_value[ev_next][HFH_FEC_JOB_W-1:0];
          job_open[s] = 1;
          job_first_out[s] = 0;
          job_wgt_cycle[s] = -1;
        end
        EV_WGT: begin
          if (used_wgt) break;
          used_wgt = 1;
          era_fix_wgt_valid <= 1'b1;
          era_fix_wgt_slot  <= s[HFH_SLOT_W-1:0];
          era_fix_wgt_pos   <= ev_arg[ev_next][HFH_FEC_POS_W-1:0];
          era_fix_wgt_data  <= ev_value[ev_next][HFH_FEC_WGT_W-1:0];
          if (job_wgt_cycle[s] < 0) job_wgt_cycle[s] = cyc + 1;
        end
        EV_ERA_DONE: begin
          if (used_era) break;
          used_era = 1;
          era_fix_done_valid <= 1'b1;
          era_fix_done_slot  <= s[HFH_SLOT_W-1:0];
        end
        EV_KES_FAIL: begin
          if (used_fail) break;
          used_fail = 1;
          kes_fix_fail_valid  <= 1'b1;
          kes_fix_fail_slot   <= s[HFH_SLOT_W-1:0];
          kes_fix_fail_column <= ev_arg[ev_next][HFH_FEC_COL_W-1:0];
        end
        EV_KES_DONE: begin
          if (used_kes) break;
          used_kes = 1;
          kes_fix_done_valid <= 1'b1;
          kes_fix_done_slot  <= s[HFH_SLOT_W-1:0];
          job_wgt_cycle[s] = cyc + 1;
        end
        EV_SKIP: syn_fix_skip[s*HFH_FEC_POSITIONS+ev_arg[ev_next]] <= 1'b1;
        EV_CHAN_CLEAR: begin
          if (used_clear) break;
          used_clear = 1;
          arb_chan_clear_valid   <= 1'b1;
          arb_chan_clear_channel <= ev_arg[ev_next][HFH_CH_W-1:0];
        end
        default: quiesce_request = 1'b1;
      endcase
      ev_next++;
    end

    // Slot done frees the slot's skip bits
    if (rst_n && fix_slot_done_valid) begin
      if (!job_open[fix_slot_done_slot]) begin
        $display("ERROR cycle %0d: slot done for slot %0d without a job", cyc, fix_slot_done_slot);
        errors++;
      end
      job_open[fix_slot_done_slot] = 0;
      syn_fix_skip[fix_slot_done_slot*HFH_FEC_POSITIONS+:HFH_FEC_POSITIONS] <= '0;
    end

    if (verbose && rst_n && fix_slot_done_valid) begin
      $display("cycle %0d: done %0d slot %0d finish %0d/%0d jobs %b", cyc, fix_slot_done_valid,
               fix_slot_done_slot, dut.u_sched.finish_any, dut.u_sched.finish_slot,
               dut.u_sched.slot_job_valid);
    end
    if (verbose && rst_n && fix_out_valid) begin
      $display("cycle %0d: out slot %0d pos %0d word %0d data %016x", cyc, fix_out_slot,
               fix_out_pos, fix_out_word, fix_out_data);
    end

    // Latency of the first rebuilt word of every job
    if (rst_n && fix_out_valid && !job_first_out[fix_out_slot]) begin
      int lat;
      lat = cyc - job_wgt_cycle[fix_out_slot];
      job_first_out[fix_out_slot] = 1;
      $display("slot %0d: first rebuilt word %0d cycles after its first weights or decode",
               fix_out_slot, lat);
      if (lat > latency_max) latency_max = lat;
    end
  end

  // SINK
  byte unsigned got[$];
  int fail_total = 0;

  function automatic int find_seq(longint unsigned seq);
    for (int i = 0; i < exp_n; i++) if (exp_seq[i] == seq) return i;
    return -1;
  endfunction

  always @(posedge clk) begin
    if (rst_n && fix_hdr_valid && fix_hdr_ready) begin
      int i;
      i = find_seq(fix_hdr_seq);
      if (i < 0) begin
        $display("ERROR cycle %0d: header of unexpected sequence %0d", cyc, fix_hdr_seq);
        errors++;
      end else begin
        if (exp_hdr_seen[i] || fix_hdr_channel != exp_channel[i] ||
            fix_hdr_count != exp_count[i] || fix_hdr_plen != exp_len[i] ||
            fix_hdr_kind != HFH_KIND_DATA) begin
          $display("ERROR cycle %0d: header seq %0d channel %0d count %0d plen %0d kind %0d", cyc,
                   fix_hdr_seq, fix_hdr_channel, fix_hdr_count, fix_hdr_plen, fix_hdr_kind);
          errors++;
        end
        exp_hdr_seen[i] = 1;
      end
      headers_taken++;
    end

    if (rst_n && fix_beat_valid && fix_beat_ready) begin
      if (fix_beat_first != (got.size() == 0)) begin
        $display("ERROR cycle %0d: first flag %0d with %0d bytes collected", cyc, fix_beat_first,
                 got.size());
        errors++;
      end
      for (int b = 0; b < 8; b++) if (fix_beat_keep[b]) got.push_back(fix_beat_data[8*b+:8]);
      if (fix_beat_last) begin
        longint unsigned seq;
        int i;
        seq = 0;
        for (int b = 0; b < 8; b++) seq = (seq << 8) | got[b];
        i = find_seq(seq);
        if (i < 0 || exp_data_seen[i]) begin
          $display("ERROR cycle %0d: payload of sequence %0d not expected", cyc, seq);
          errors++;
        end else begin
          exp_data_seen[i] = 1;
          if (got.size() != exp_len[i]) begin
            $display("ERROR cycle %0d: seq %0d length %0d, expected %0d", cyc, seq, got.size(),
                     exp_len[i]);
            errors++;
          end else begin
            for (int b = 0; b < exp_len[i]; b++) begin
              if (got[b] != exp_bytes[i][b]) begin
                $display("ERROR cycle %0d: seq %0d byte %0d is %02x, expected %02x", cyc, seq, b,
                         got[b], exp_bytes[i][b]);
                errors++;
                break;
              end
            end
          end
        end
        got.delete();
        payloads_taken++;
      end
    end

    if (rst_n && fix_kes_abandon_valid) abandon_seen[fix_kes_abandon_slot]++;

    if (rst_n && fec_fail_valid) begin
      fail_seen[fec_fail_channel]++;
      fail_total++;
    end
  end

  // RUN
  initial begin
    int fd;
    int idle;
    int clear_left;
    if (!$value$plusargs("dir=%s", dir)) $fatal(1, "ERROR +dir= missing");
    if (!$value$plusargs("res=%s", res_file)) res_file = "";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    verbose = $test$plusargs("verbose");
    void'($urandom(seed));
    load_files();
    csr_chan_prof = '0;
    for (int p = 0; p < HFH_PROFILES; p++) csr_prof[p*HFH_PROF_W+:HFH_PROF_W] = profile();
    csr_time = '0;
    syn_fix_skip = '0;
    syn_fail_valid = 1'b0;
    syn_fail_channel = '0;
    arb_chan_clear_channel = '0;
    #0.5 rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    idle  = 0;
    while (cyc < TIMEOUT) begin
      @(posedge clk);
      cyc++;
      csr_time <= csr_time + 1;

      // Datapath reset: quiesce, wait for idle, then clear for 16 cycles
      if (quiesce_request && !quiesce && !clear) begin
        $display("cycle %0d: quiesce with %0d headers and %0d payloads released, release %0s", cyc,
                 headers_taken, payloads_taken, fix_idle ? "idle" : "in progress");
        quiesce <= 1'b1;
      end
      if (quiesce && !clear && fix_idle) begin
        if (got.size() != 0 || headers_taken != payloads_taken) begin
          $display("ERROR cycle %0d: idle under quiesce with a packet partly released", cyc);
          errors++;
        end
        $display("cycle %0d: clear after quiesce, %0d packets released, release state %0d", cyc,
                 payloads_taken, dut.u_rel.state);
        clear <= 1'b1;
        clear_left = 16;
      end
      if (clear) begin
        clear_left--;
        if (clear_left == 0) begin
          clear   <= 1'b0;
          quiesce <= 1'b0;
          quiesce_request = 1'b0;
          for (int s = 0; s < SLOTS; s++) job_open[s] = 0;
          syn_fix_skip <= '0;
        end
      end
      if (ev_next == ev_count && !quiesce && !clear && fix_idle && dut.u_records.empty &&
          dut.u_sched.slot_job_valid == '0)
        idle++;
      else idle = 0;
      if (idle > 200) break;
    end
    if (cyc >= TIMEOUT) begin
      $display("ERROR timeout, %0d of %0d events applied", ev_next, ev_count);
      errors++;
    end
    for (int i = 0; i < exp_n; i++) begin
      if (exp_hdr_seen[i] != exp_data_seen[i] ||
          (!exp_optional[i] && (!exp_hdr_seen[i] || !exp_data_seen[i]))) begin
        $display("ERROR packet seq %0d of channel %0d: header %0d, payload %0d", exp_seq[i],
                 exp_channel[i], exp_hdr_seen[i], exp_data_seen[i]);
        errors++;
      end
    end
    for (int c = 0; c < HFH_CHANNELS; c++) begin
      if ((fail_seen[c] != 0) != (fail_expected[c] != 0)) begin
        $display("ERROR channel %0d: %0d failure reports, %0d failed packets expected", c,
                 fail_seen[c], fail_expected[c]);
        errors++;
      end
    end
    for (int s = 0; s < SLOTS; s++) begin
      if (job_open[s]) begin
        $display("ERROR slot %0d: job never finished", s);
        errors++;
      end
      if (abandon_seen[s] != abandon_expected[s]) begin
        $display("ERROR slot %0d: %0d abandon pulses, %0d expected", s, abandon_seen[s],
                 abandon_expected[s]);
        errors++;
      end
    end
    $display("packets %0d, failure reports %0d, largest first-word latency %0d cycles", exp_n,
             fail_total, latency_max);
    if (res_file != "") begin
      fd = $fopen(res_file, "w");
      if (errors == 0) $fdisplay(fd, "PASS");
      else $fdisplay(fd, "FAIL %0d errors", errors);
      $fclose(fd);
    end
    $display("TEST %s after %0d cycles, %0d errors", errors == 0 ? "PASS" : "FAIL", cyc, errors);
    $finish;
  end

endmodule
