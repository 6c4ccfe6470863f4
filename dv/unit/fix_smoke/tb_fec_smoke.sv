// Designer smoke test of hfh_fec: radio blocks in on R, rebuilt packets and first-word latency out.

module tb_fec_smoke;

  `include "hfh_defs.vh"
  `include "hfh_fec_defs.vh"

  localparam int LINES = HFH_LINES;
  localparam int MAX_RECORDS = 200000;
  localparam int MAX_PACKETS = 64;
  localparam int TIMEOUT = 200000;
  localparam int EV_W = HFH_FX_EV_N * HFH_EV_CNT_W;
  localparam int TARGET = 64;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #1 clk = ~clk;

  // DUT PORTS
  logic [LINES-1:0] rx_beat_valid;
  logic [LINES*HFH_DATA_W-1:0] rx_beat_data;
  logic [LINES*HFH_KEEP_W-1:0] rx_beat_keep;
  logic [LINES-1:0] rx_beat_first;
  logic [LINES-1:0] rx_beat_last;
  logic [LINES-1:0] rx_hdr_valid;
  logic [LINES*HFH_KIND_W-1:0] rx_hdr_kind;
  logic [LINES*HFH_CH_W-1:0] rx_hdr_channel;
  logic [LINES*HFH_SESS_W-1:0] rx_hdr_session;
  logic [LINES*HFH_SEQ_W-1:0] rx_hdr_seq;
  logic [LINES*HFH_CNT_W-1:0] rx_hdr_count;
  logic [LINES*HFH_PLEN_W-1:0] rx_hdr_plen;
  logic [LINES*HFH_POFF_W-1:0] rx_hdr_poff;
  logic [LINES*HFH_TS_W-1:0] rx_hdr_time;
  logic [LINES*HFH_TAG_W-1:0] rx_hdr_tag;
  logic [LINES*32-1:0] rx_hdr_fec;
  logic [LINES-1:0] rx_fc_valid;
  logic [LINES-1:0] rx_fc_bad;
  logic [LINES*HFH_TAG_W-1:0] rx_fc_tag;
  logic [HFH_CHANNELS-1:0] csr_chan_fec;
  logic [HFH_CHANNELS*HFH_PROF_IDX_W-1:0] csr_chan_prof;
  logic [HFH_PROFILES*HFH_PROF_W-1:0] csr_prof;
  logic [HFH_TS_W-1:0] csr_time;
  logic [7:0] csr_fec_b;
  logic [15:0] csr_fec_settle;
  logic [23:0] csr_block_timeout;
  logic clear;
  logic quiesce;
  logic arb_chan_clear_valid;
  logic [HFH_CH_W-1:0] arb_chan_clear_channel;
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
  logic sus_wr_valid;
  logic sus_wr_ready;
  logic [HFH_SUS_ROW_W-1:0] sus_wr_row;
  logic [HFH_DATA_W-1:0] sus_wr_data;
  logic sus_wr_last;
  logic sus_done_valid;
  logic [HFH_SUS_ROW_W-1:0] sus_done_row;
  logic sus_done_ok;
  logic sus_free_valid;
  logic [HFH_SUS_ROW_W-1:0] sus_free_row;
  logic sus_rd_valid;
  logic sus_rd_ready;
  logic [HFH_SUS_ROW_W-1:0] sus_rd_row;
  logic [HFH_SUS_WORD_IDX_W-1:0] sus_rd_word;
  logic sus_rsp_valid;
  logic [HFH_HOLD_WORD_W-1:0] sus_rsp_data;
  logic [HFH_CHANNELS-1:0] fec_busy;
  logic fec_fail_valid;
  logic [HFH_CH_W-1:0] fec_fail_channel;
  logic [EV_W-1:0] fx_event;
  logic fec_idle;

  hfh_fec dut (.*);

  function automatic logic [HFH_PROF_W-1:0] profile();
    logic [HFH_PROF_W-1:0] p = '0;
    p[HFH_PF_SEQ_W+:4]   = 4'd8;
    p[HFH_PF_CNT_OFF+:8] = 8'd8;
    p[HFH_PF_CNT_W+:2]   = 2'd2;
    p[HFH_PF_MSG_OFF+:8] = 8'd10;
    p[HFH_PF_LEN_W+:2]   = 2'd2;
    return p;
  endfunction

  // STIMULUS
  typedef struct {
    longint unsigned cycle;
    int line;
    int kind;
    logic [63:0] data;
    logic first;
    logic last;
    logic [2:0] hkind;
    logic [5:0] channel;
    logic [63:0] seq;
    logic [15:0] count;
    logic [10:0] plen;
    logic [2:0] poff;
    logic [31:0] fec;
    logic bad;
  } record_t;

  record_t records[MAX_RECORDS];
  int record_count = 0;
  string dir;
  string res_file;
  int seed;
  int errors = 0;

  int exp_channel[MAX_PACKETS];
  longint unsigned exp_seq[MAX_PACKETS];
  int exp_count[MAX_PACKETS];
  int exp_len[MAX_PACKETS];
  byte unsigned exp_bytes[MAX_PACKETS][1472];
  bit exp_optional[MAX_PACKETS];
  bit exp_hdr_seen[MAX_PACKETS];
  bit exp_data_seen[MAX_PACKETS];
  int exp_n = 0;
  longint kth_cycle[HFH_CHANNELS];
  longint first_out[HFH_CHANNELS];

  task automatic load_files();
    int fd;
    int n;
    int channel;
    int optional;
    longint when;
    string hex;
    logic [63:0] v[14];
    fd = $fopen({dir, "/stim.txt"}, "r");
    if (fd == 0) $fatal(1, "ERROR cannot open stim.txt");
    while (!$feof(
        fd
    )) begin
      n = $fscanf(
          fd,
          "%h %h %h %h %h %h %h %h %h %h %h %h %h %h\n",
          v[0],
          v[1],
          v[2],
          v[3],
          v[4],
          v[5],
          v[6],
          v[7],
          v[8],
          v[9],
          v[10],
          v[11],
          v[12],
          v[13]
      );
      if (n != 14) break;
      records[record_count] = '{
          v[0],
          int'(v[1]),
          int'(v[2]),
          v[3],
          v[4][0],
          v[5][0],
          v[6][2:0],
          v[7][5:0],
          v[8],
          v[9][15:0],
          v[10][10:0],
          v[11][2:0],
          v[12][31:0],
          v[13][0]
      };
      record_count++;
    end
    $fclose(fd);
    fd = $fopen({dir, "/kth.txt"}, "r");
    if (fd == 0) $fatal(1, "ERROR cannot open kth.txt");
    while (!$feof(
        fd
    )) begin
      n = $fscanf(fd, "%d %d\n", channel, when);
      if (n == 2) kth_cycle[channel] = when;
    end
    $fclose(fd);
    fd = $fopen({dir, "/expect.txt"}, "r");
    if (fd == 0) $fatal(1, "ERROR cannot open expect.txt");
    while (!$feof(
        fd
    )) begin
      n = $fscanf(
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
      if (n == 6) begin
        for (int i = 0; i < exp_len[exp_n]; i++) begin
          exp_bytes[exp_n][i] = byte'(hex.substr(2 * i, 2 * i + 1).atohex());
        end
        exp_n++;
      end
    end
    $fclose(fd);
    $display("loaded %0d line records, %0d packets", record_count, exp_n);
  endtask

  // LINE DRIVER
  longint unsigned cycle = 0;
  int next_record = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    csr_time <= csr_time + 1;
  end

  always @(posedge clk) begin
    rx_beat_valid <= '0;
    rx_hdr_valid  <= '0;
    rx_fc_valid   <= '0;
    while (rst_n && next_record < record_count && records[next_record].cycle <= cycle + 1) begin
      automatic record_t r = records[next_record];
      case (r.kind)
        0: begin
          rx_beat_valid[r.line] <= 1'b1;
          rx_beat_data[r.line*64+:64] <= r.data;
          rx_beat_first[r.line] <= r.first;
          rx_beat_last[r.line] <= r.last;
        end
        1: begin
          rx_hdr_valid[r.line] <= 1'b1;
          rx_hdr_kind[r.line*3+:3] <= r.hkind;
          rx_hdr_channel[r.line*6+:6] <= r.channel;
          rx_hdr_seq[r.line*64+:64] <= r.seq;
          rx_hdr_count[r.line*16+:16] <= r.count;
          rx_hdr_plen[r.line*11+:11] <= r.plen;
          rx_hdr_poff[r.line*3+:3] <= r.poff;
          rx_hdr_fec[r.line*32+:32] <= r.fec;
        end
        default: begin
          rx_fc_valid[r.line] <= 1'b1;
          rx_fc_bad[r.line]   <= r.bad;
        end
      endcase
      next_record++;
    end
  end

  // HOLD STORE MODEL
  // Suspect rows are kept as written, reads answer 3 cycles later in order.
  logic [HFH_HOLD_WORD_W-1:0] sus_mem[HFH_SUS_ROWS*HFH_SUS_WORDS];
  int sus_beat = 0;
  longint sus_due[$];
  logic [HFH_HOLD_WORD_W-1:0] sus_words[$];

  always @(posedge clk) begin
    sus_done_valid <= 1'b0;
    sus_rsp_valid  <= 1'b0;
    if (rst_n && sus_wr_valid && sus_wr_ready) begin
      sus_mem[int'(sus_wr_row)*HFH_SUS_WORDS+sus_beat/4][(sus_beat%4)*64+:64] <= sus_wr_data;
      sus_beat = sus_wr_last ? 0 : sus_beat + 1;
      if (sus_wr_last) begin
        sus_done_valid <= 1'b1;
        sus_done_row <= sus_wr_row;
        sus_done_ok <= 1'b1;
      end
    end
    if (rst_n && sus_rd_valid && sus_rd_ready) begin
      sus_due.push_back(longint'(cycle) + 3);
      sus_words.push_back(sus_mem[int'(sus_rd_row)*HFH_SUS_WORDS+int'(sus_rd_word)]);
    end
    if (sus_due.size() > 0 && sus_due[0] <= longint'(cycle) + 1) begin
      void'(sus_due.pop_front());
      sus_rsp_valid <= 1'b1;
      sus_rsp_data  <= sus_words.pop_front();
    end
    sus_rd_ready   <= ($urandom_range(0, 9) < 7);
    fix_hdr_ready  <= ($urandom_range(0, 9) < 5);
    fix_beat_ready <= ($urandom_range(0, 9) < 8);
  end

  // LATENCY
  // From the cycle of the last beat of a block's k-th position to the first rebuilt word
  // of that block at the output of the correction datapath.
  logic [HFH_CH_W-1:0] slot_channel[HFH_SLOTS];
  int latency_max = 0;

  longint job_cycle[HFH_SLOTS];
  longint weight_cycle[HFH_SLOTS];

  always @(posedge clk) begin
    if (rst_n && dut.syn_job_valid) begin
      slot_channel[dut.syn_job_slot] <= dut.syn_job_data[HFH_JOB_CHANNEL+:HFH_CH_W];
      job_cycle[dut.syn_job_slot] = longint'(cycle);
      weight_cycle[dut.syn_job_slot] = -1;
    end
    if (rst_n && dut.era_fix_wgt_valid && weight_cycle[dut.era_fix_wgt_slot] < 0) begin
      weight_cycle[dut.era_fix_wgt_slot] = longint'(cycle);
    end
    if (rst_n && dut.u_fix.fix_out_valid) begin
      automatic int channel = int'(slot_channel[dut.u_fix.fix_out_slot]);
      if (first_out[channel] < 0) begin
        automatic int latency = int'(longint'(cycle) - kth_cycle[channel]);
        first_out[channel] = longint'(cycle);
        $display("channel %0d: first rebuilt word %0d cycles after its k-th position (job %0d,",
                 channel, latency, job_cycle[dut.u_fix.fix_out_slot] - kth_cycle[channel],
                 " first weights %0d)", weight_cycle[dut.u_fix.fix_out_slot] - kth_cycle[channel]);
        if (latency > latency_max) latency_max = latency;
      end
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
      automatic int i = find_seq(fix_hdr_seq);
      if (i < 0 || exp_hdr_seen[i] || fix_hdr_channel != exp_channel[i] ||
          fix_hdr_count != exp_count[i] || fix_hdr_plen != exp_len[i] ||
          fix_hdr_kind != HFH_KIND_DATA) begin
        $display("ERROR cycle %0d: header seq %0d channel %0d count %0d plen %0d kind %0d", cycle,
                 fix_hdr_seq, fix_hdr_channel, fix_hdr_count, fix_hdr_plen, fix_hdr_kind);
        errors++;
      end else begin
        exp_hdr_seen[i] = 1;
      end
    end

    if (rst_n && fix_beat_valid && fix_beat_ready) begin
      for (int b = 0; b < 8; b++) if (fix_beat_keep[b]) got.push_back(fix_beat_data[8*b+:8]);
      if (fix_beat_last) begin
        automatic longint unsigned seq = 0;
        automatic int i;
        for (int b = 0; b < 8; b++) seq = (seq << 8) | got[b];
        i = find_seq(seq);
        if (i < 0 || exp_data_seen[i] || got.size() != exp_len[i]) begin
          $display("ERROR cycle %0d: payload of sequence %0d, %0d bytes, not expected", cycle, seq,
                   got.size());
          errors++;
        end else begin
          exp_data_seen[i] = 1;
          for (int b = 0; b < exp_len[i]; b++) begin
            if (got[b] != exp_bytes[i][b]) begin
              $display("ERROR cycle %0d: seq %0d byte %0d is %02x, expected %02x", cycle, seq, b,
                       got[b], exp_bytes[i][b]);
              errors++;
              break;
            end
          end
        end
        got.delete();
      end
    end

    if (rst_n && fec_fail_valid) begin
      $display("ERROR cycle %0d: failure report for channel %0d", cycle, fec_fail_channel);
      errors++;
    end
  end

  // RUN
  initial begin
    int fd;
    int idle;
    if (!$value$plusargs("dir=%s", dir)) $fatal(1, "ERROR +dir= missing");
    if (!$value$plusargs("res=%s", res_file)) res_file = "";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int c = 0; c < HFH_CHANNELS; c++) begin
      kth_cycle[c] = -1;
      first_out[c] = -1;
    end
    load_files();
    rx_beat_keep = '1;
    rx_hdr_session = '0;
    rx_hdr_time = '0;
    rx_hdr_tag = '0;
    rx_fc_tag = '0;
    rx_beat_data = '0;
    rx_beat_first = '0;
    rx_beat_last = '0;
    rx_hdr_kind = '0;
    rx_hdr_channel = '0;
    rx_hdr_seq = '0;
    rx_hdr_count = '0;
    rx_hdr_plen = '0;
    rx_hdr_poff = '0;
    rx_hdr_fec = '0;
    rx_fc_bad = '0;
    csr_chan_fec = '0;
    for (int c = 0; c < HFH_CHANNELS; c++) if (kth_cycle[c] >= 0) csr_chan_fec[c] = 1'b1;
    csr_chan_prof = '0;
    for (int p = 0; p < HFH_PROFILES; p++) csr_prof[p*HFH_PROF_W+:HFH_PROF_W] = profile();
    csr_time = '0;
    csr_fec_b = 8'd1;
    csr_fec_settle = 16'd2000;
    csr_block_timeout = 24'hFF_FFFF;
    clear = 1'b0;
    quiesce = 1'b0;
    arb_chan_clear_valid = 1'b0;
    arb_chan_clear_channel = '0;
    sus_wr_ready = 1'b1;
    #0.5 rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    idle  = 0;
    while (cycle < TIMEOUT) begin
      @(posedge clk);
      if (next_record == record_count && fec_idle && dut.u_fix.u_records.empty &&
          dut.u_fix.u_sched.slot_job_valid == '0)
        idle++;
      else idle = 0;
      if (idle > 500) break;
    end
    if (cycle >= TIMEOUT) begin
      $display("ERROR timeout, %0d of %0d line records applied", next_record, record_count);
      errors++;
    end
    for (int i = 0; i < exp_n; i++) begin
      if (exp_optional[i] && exp_hdr_seen[i]) begin
        $display("late position seq %0d of channel %0d was rebuilt as well", exp_seq[i],
                 exp_channel[i]);
      end
      if (exp_hdr_seen[i] != exp_data_seen[i] ||
          (!exp_optional[i] && (!exp_hdr_seen[i] || !exp_data_seen[i]))) begin
        $display("ERROR packet seq %0d of channel %0d: header %0d, payload %0d", exp_seq[i],
                 exp_channel[i], exp_hdr_seen[i], exp_data_seen[i]);
        errors++;
      end
    end
    for (int c = 0; c < HFH_CHANNELS; c++) begin
      if (kth_cycle[c] >= 0 && first_out[c] < 0) begin
        $display("ERROR channel %0d: no rebuilt word", c);
        errors++;
      end
    end
    $display("packets %0d, largest first-word latency %0d cycles (target %0d)", exp_n, latency_max,
             TARGET);
    if (latency_max > TARGET) begin
      $display("ERROR first-word latency %0d cycles over the target of %0d", latency_max, TARGET);
      errors++;
    end
    if (res_file != "") begin
      fd = $fopen(res_file, "w");
      if (errors == 0) $fdisplay(fd, "PASS latency %0d", latency_max);
      else $fdisplay(fd, "FAIL %0d errors, latency %0d", errors, latency_max);
      $fclose(fd);
    end
    $display("TEST %s after %0d cycles, %0d errors", errors == 0 ? "PASS" : "FAIL", cycle, errors);
    $finish;
  end

endmodule
