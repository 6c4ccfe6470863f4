module tb_syn_smoke;

  localparam int LINES = 3;
  localparam int WORDS = 185;
  localparam int JOB_W = 341;
  localparam int EV_N = 14;
  localparam int CHANNEL = 5;
  localparam int MAX_RECORDS = 200000;
  localparam int MAX_JOBS = 4;
  localparam int MAX_ROWS = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic clear = 1'b0;
  logic [63:0] chan_fec = 64'd1 << CHANNEL;
  logic [7:0] fec_b = 8'd1;
  always #1 clk = ~clk;

  // DUT PORTS
  logic [LINES-1:0] rx_beat_valid;
  logic [LINES*64-1:0] rx_beat_data;
  logic [LINES-1:0] rx_beat_first;
  logic [LINES-1:0] rx_beat_last;
  logic [LINES-1:0] rx_hdr_valid;
  logic [LINES*3-1:0] rx_hdr_kind;
  logic [LINES*6-1:0] rx_hdr_channel;
  logic [LINES*64-1:0] rx_hdr_seq;
  logic [LINES*16-1:0] rx_hdr_count;
  logic [LINES*11-1:0] rx_hdr_plen;
  logic [LINES*3-1:0] rx_hdr_poff;
  logic [31:0] rx_hdr_fec;
  logic [LINES-1:0] rx_fc_valid;
  logic [LINES-1:0] rx_fc_bad;
  logic syn_job_valid;
  logic [1:0] syn_job_slot;
  logic [JOB_W-1:0] syn_job_data;
  logic [255:0] syn_fix_skip;
  logic syn_fail_valid;
  logic [5:0] syn_fail_channel;
  logic fix_slot_done_valid;
  logic [1:0] fix_slot_done_slot;
  logic fix_syn_rd_valid;
  logic [1:0] fix_syn_rd_slot;
  logic [7:0] fix_syn_rd_word;
  logic [1023:0] syn_fix_rd_data;
  logic [1023:0] syn_kes_rd_data;
  logic sus_wr_valid;
  logic sus_wr_ready;
  logic [5:0] sus_wr_row;
  logic [63:0] sus_wr_data;
  logic sus_wr_last;
  logic sus_done_valid;
  logic [5:0] sus_done_row;
  logic sus_done_ok;
  logic sus_free_valid;
  logic [5:0] sus_free_row;
  logic [63:0] fec_busy;
  logic [EV_N*3-1:0] syn_event;

  hfh_syn dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .clear                 (clear),
      .rx_beat_valid         (rx_beat_valid),
      .rx_beat_data          (rx_beat_data),
      .rx_beat_first         (rx_beat_first),
      .rx_beat_last          (rx_beat_last),
      .rx_hdr_valid          (rx_hdr_valid),
      .rx_hdr_kind           (rx_hdr_kind),
      .rx_hdr_channel        (rx_hdr_channel),
      .rx_hdr_seq            (rx_hdr_seq),
      .rx_hdr_count          (rx_hdr_count),
      .rx_hdr_plen           (rx_hdr_plen),
      .rx_hdr_poff           (rx_hdr_poff),
      .rx_hdr_fec            (rx_hdr_fec),
      .rx_fc_valid           (rx_fc_valid),
      .rx_fc_bad             (rx_fc_bad),
      .csr_chan_fec          (chan_fec),
      .csr_fec_b             (fec_b),
      .csr_fec_settle        (16'd40),
      .csr_block_timeout     (24'hFF_FFFF),
      .arb_chan_clear_valid  (1'b0),
      .arb_chan_clear_channel(6'd0),
      .syn_job_valid         (syn_job_valid),
      .syn_job_slot          (syn_job_slot),
      .syn_job_data          (syn_job_data),
      .syn_fix_skip          (syn_fix_skip),
      .syn_fail_valid        (syn_fail_valid),
      .syn_fail_channel      (syn_fail_channel),
      .fix_slot_done_valid   (fix_slot_done_valid),
      .fix_slot_done_slot    (fix_slot_done_slot),
      .fix_syn_rd_valid      (fix_syn_rd_valid),
      .fix_syn_rd_slot       (fix_syn_rd_slot),
      .fix_syn_rd_word       (fix_syn_rd_word),
      .syn_fix_rd_data       (syn_fix_rd_data),
      .kes_syn_rd_valid      (1'b0),
      .kes_syn_rd_slot       (2'd0),
      .kes_syn_rd_word       (8'd0),
      .syn_kes_rd_data       (syn_kes_rd_data),
      .kes_syn_wr_valid      (1'b0),
      .kes_syn_wr_slot       (2'd0),
      .kes_syn_wr_word       (8'd0),
      .kes_syn_wr_data       (1024'd0),
      .sus_wr_valid          (sus_wr_valid),
      .sus_wr_ready          (sus_wr_ready),
      .sus_wr_row            (sus_wr_row),
      .sus_wr_data           (sus_wr_data),
      .sus_wr_last           (sus_wr_last),
      .sus_done_valid        (sus_done_valid),
      .sus_done_row          (sus_done_row),
      .sus_done_ok           (sus_done_ok),
      .sus_free_valid        (sus_free_valid),
      .sus_free_row          (sus_free_row),
      .fec_busy              (fec_busy),
      .syn_event             (syn_event)
  );

  // STIMULUS AND EXPECTED RESULTS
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
  logic [63:0] exp_job_head[MAX_JOBS][12];
  int worst_latency = 0;
  logic [1023:0] exp_words[MAX_JOBS][WORDS];
  logic [63:0] exp_rows[MAX_ROWS][WORDS];
  int job_count = 0;
  int row_count = 0;
  int errors = 0;
  // Expected fast, slow, complete and shortage events, failures, fec_busy at the end, and
  // the first cycle of fix_slot_done
  logic [63:0] exp_end[7] = '{default: '0};

  task automatic load(input string dir);
    int fd;
    int n;
    logic [63:0] v[14];
    fd = $fopen({dir, "/stim.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open stim.txt");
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
      if (record_count == MAX_RECORDS) $fatal(1, "more than %0d stimulus records", MAX_RECORDS);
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
    if (stress) return;
    fd = $fopen({dir, "/expect.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open expect.txt");
    n = $fscanf(fd, "%h\n", job_count);
    for (int j = 0; j < job_count; j++) begin
      n = $fscanf(
          fd,
          "%h %h %h %h %h %h %h %h %h %h %h %h\n",
          exp_job_head[j][0],
          exp_job_head[j][1],
          exp_job_head[j][2],
          exp_job_head[j][3],
          exp_job_head[j][4],
          exp_job_head[j][5],
          exp_job_head[j][6],
          exp_job_head[j][7],
          exp_job_head[j][8],
          exp_job_head[j][9],
          exp_job_head[j][10],
          exp_job_head[j][11]
      );
      for (int w = 0; w < WORDS; w++) n = $fscanf(fd, "%h\n", exp_words[j][w]);
    end
    n = $fscanf(fd, "%h\n", row_count);
    for (int r = 0; r < row_count; r++) begin
      for (int w = 0; w < WORDS; w++) n = $fscanf(fd, "%h\n", exp_rows[r][w]);
    end
    n = $fscanf(
        fd,
        "%h %h %h %h %h %h %h\n",
        exp_end[0],
        exp_end[1],
        exp_end[2],
        exp_end[3],
        exp_end[4],
        exp_end[5],
        exp_end[6]
    );
    if (n != 7) $fatal(1, "expect.txt has no line of end results");
    $fclose(fd);
  endtask

  // LINE DRIVER
  longint unsigned cycle = 0;
  int next_record = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // A clear or reset cuts the packets in flight, as the receivers do: each line passes
  // nothing more until a first beat arrives after it.
  longint unsigned clear_at = 0;
  longint unsigned reset_at = 0;
  bit [LINES-1:0] cut = '0;

  always @(posedge clk) begin
    if (clear_at != 0 && cycle + 1 >= clear_at && cycle + 1 < clear_at + 16) clear <= 1'b1;
    else clear <= 1'b0;
    if (reset_at != 0 && cycle + 1 >= reset_at && cycle + 1 < reset_at + 4) rst_n <= 1'b0;
    else if (reset_at != 0 && cycle + 1 == reset_at + 4) rst_n <= 1'b1;
  end

  always @(posedge clk) begin
    rx_beat_valid <= '0;
    rx_hdr_valid  <= '0;
    rx_fc_valid   <= '0;
    while (next_record < record_count && records[next_record].cycle <= cycle + 1) begin
      automatic record_t r = records[next_record];
      automatic bit blocked = 1'b0;
      if ((clear_at != 0 && cycle + 1 >= clear_at && cycle + 1 <= clear_at + 16) ||
          (reset_at != 0 && cycle + 1 >= reset_at && cycle + 1 <= reset_at + 5))
        cut = '1;
      if (cut[r.line]) begin
        if (r.kind == 0 && r.first &&
            !(clear_at != 0 && cycle + 1 >= clear_at && cycle + 1 <= clear_at + 16) &&
            !(reset_at != 0 && cycle + 1 >= reset_at && cycle + 1 <= reset_at + 5))
          cut[r.line] = 1'b0;
        else blocked = 1'b1;
      end
      if (blocked) r.kind = 3;
      case (r.kind)
        3: ;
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
          if (r.line == 2) rx_hdr_fec <= r.fec;
        end
        default: begin
          rx_fc_valid[r.line] <= 1'b1;
          rx_fc_bad[r.line]   <= r.bad;
        end
      endcase
      next_record++;
    end
  end

  // FIX MODEL
  // Jobs queue up. Each is read word by word, compared or dumped, and then finished.
  int jobs_seen = 0;
  int read_word = -1;
  int read_job = 0;
  logic [1:0] read_slot;
  int check_pipe[2] = '{-1, -1};
  int check_job[2] = '{0, 0};
  int done_delay = -1;
  logic [1:0] done_slot;
  logic [1:0] job_slots[$];
  logic [JOB_W-1:0] job_records[$];
  bit in_clear = 1'b0;
  int job_numbers[$];
  bit stress = 1'b0;
  int dump_fd = 0;

  always @(posedge clk) begin
    fix_syn_rd_valid <= 1'b0;
    fix_slot_done_valid <= 1'b0;
    if (!rst_n || clear) begin
      job_slots.delete();
      job_numbers.delete();
      job_records.delete();
      if (stress && !in_clear && cycle > 8) $fdisplay(dump_fd, "C");
      in_clear   = 1'b1;
      read_word  = -1;
      done_delay = -1;
    end else if (syn_job_valid) begin
      in_clear = 1'b0;
      if (stress) begin
        job_records.push_back(syn_job_data);
      end else if (jobs_seen >= job_count) begin
        $display("ERROR unexpected job %0d", jobs_seen);
        errors++;
      end else begin
        logic [63:0] got[11];
        got[0]  = syn_job_data[5:0];
        got[1]  = syn_job_data[13:6];
        got[2]  = syn_job_data[20:14];
        got[3]  = syn_job_data[27:21];
        got[4]  = syn_job_data[35:28];
        got[5]  = syn_job_data[36];
        got[6]  = syn_job_data[100:37];
        got[7]  = syn_job_data[164:101];
        got[8]  = syn_job_data[228:165];
        got[9]  = syn_job_data[340:325];
        got[10] = syn_job_data[325] ? syn_job_data[234:229] : '0;
        for (int f = 0; f < 11; f++) begin
          if (got[f] !== exp_job_head[jobs_seen][f]) begin
            $display("ERROR job %0d field %0d: got %h expected %h", jobs_seen, f, got[f],
                     exp_job_head[jobs_seen][f]);
            errors++;
          end
        end
        $display("job %0d block %0d slot %0d at cycle %0d", jobs_seen, got[1], syn_job_slot, cycle);
        // Cycles from the k-th position's last beat at the input to the job
        if (exp_job_head[jobs_seen][11] != 0) begin
          $display("job %0d freeze latency %0d cycles", jobs_seen,
                   cycle - exp_job_head[jobs_seen][11]);
          if (int'(cycle - exp_job_head[jobs_seen][11]) > worst_latency)
            worst_latency = int'(cycle - exp_job_head[jobs_seen][11]);
        end
      end
      job_slots.push_back(syn_job_slot);
      job_numbers.push_back(jobs_seen);
      jobs_seen++;
    end
    if (read_word < 0 && done_delay < 0 && job_slots.size() != 0) begin
      read_slot = job_slots.pop_front();
      read_job  = job_numbers.pop_front();
      read_word = 0;
      // The record is written when its words are read, so the dump keeps them together.
      if (stress) $fdisplay(dump_fd, "J %0d %h", read_slot, job_records.pop_front());
    end
    if (read_word >= 0 && read_word < WORDS) begin
      fix_syn_rd_valid <= 1'b1;
      fix_syn_rd_slot  <= read_slot;
      fix_syn_rd_word  <= 8'(read_word);
      read_word++;
    end else if (read_word == WORDS) begin
      read_word  = -1;
      done_delay = 6 + $urandom_range(40);
      done_slot  = read_slot;
    end
    if (done_delay == 0 && cycle >= exp_end[6]) begin
      fix_slot_done_valid <= 1'b1;
      fix_slot_done_slot  <= done_slot;
    end
    if (done_delay > 0 || (done_delay == 0 && cycle >= exp_end[6])) done_delay--;

    // Data comes back from a register two cycles after the read.
    if (check_pipe[1] >= 0) begin
      if (stress) begin
        $fdisplay(dump_fd, "W %h", syn_fix_rd_data);
      end else if (check_job[1] < job_count &&
                   syn_fix_rd_data !== exp_words[check_job[1]][check_pipe[1]]) begin
        $display("ERROR job %0d word %0d differs", check_job[1], check_pipe[1]);
        errors++;
      end
    end
    check_pipe[1] = check_pipe[0];
    check_job[1]  = check_job[0];
    check_pipe[0] = (fix_syn_rd_valid) ? int'(fix_syn_rd_word) : -1;
    check_job[0]  = read_job;
  end

  // HOLD STORE MODEL
  // In stress runs one row in ten is dropped as if the memory were full.
  int rows_seen = 0;
  int row_beat = 0;
  int answer_delay = -1;
  logic [5:0] answer_row;
  logic answer_ok;
  logic [63:0] row_data[WORDS];

  always @(posedge clk) begin
    sus_done_valid <= 1'b0;
    sus_wr_ready   <= ($urandom_range(3) != 0);
    if (!rst_n || clear) begin
      row_beat = 0;
      answer_delay = -1;
    end else if (sus_wr_valid && sus_wr_ready) begin
      if (!stress && rows_seen < row_count && sus_wr_data !== exp_rows[rows_seen][row_beat]) begin
        $display("ERROR row %0d beat %0d: got %h expected %h", rows_seen, row_beat, sus_wr_data,
                 exp_rows[rows_seen][row_beat]);
        errors++;
      end
      if (sus_wr_last != (row_beat == WORDS - 1)) begin
        $display("ERROR row %0d beat %0d: last flag", rows_seen, row_beat);
        errors++;
      end
      row_data[row_beat] = sus_wr_data;
      row_beat++;
      if (sus_wr_last) begin
        rows_seen++;
        row_beat = 0;
        answer_delay = 3;
        answer_row = sus_wr_row;
        answer_ok = !stress || ($urandom_range(9) != 0);
        if (stress) begin
          $fwrite(dump_fd, "R %0d %0d", sus_wr_row, answer_ok);
          for (int w = 0; w < WORDS; w++) $fwrite(dump_fd, " %h", row_data[w]);
          $fwrite(dump_fd, "\n");
        end
      end
    end
    if (answer_delay == 0) begin
      sus_done_valid <= 1'b1;
      sus_done_row   <= answer_row;
      sus_done_ok    <= answer_ok;
    end
    if (answer_delay >= 0) answer_delay--;
  end

  // TRACE
  bit trace = 1'b0;
  always @(posedge clk) begin
    if (trace && rst_n) begin
      if (dut.u_place.p3_valid)
        $display(
            "%0d place line %0d ch %0d fec %0d cand %0d blk %0d pos %0d found %0d slot %0d discard %0d placed %0d added %0d take %0d",
            cycle,
            dut.u_place.p3_line,
            dut.u_place.p3_channel,
            dut.u_place.p3_fec_en,
            dut.u_place.p3_cand,
            dut.u_place.p3_block,
            dut.u_place.p3_pos,
            dut.u_place.p3_found,
            dut.u_place.d3_slot,
            dut.u_place.p3_discard,
            dut.u_place.d3_placed,
            dut.u_place.d3_added,
            dut.u_place.d3_take
        );
      for (int l = 0; l < LINES; l++) begin
        if (dut.evt_valid[l])
          $display(
              "%0d event line %0d slot %0d pos %0d resolve %0d bad %0d",
              cycle,
              l,
              dut.evt_slot[l*2+:2],
              dut.evt_pos[l*6+:6],
              dut.evt_resolve[l],
              dut.evt_bad[l]
          );
      end
      if (syn_job_valid) $display("%0d job slot %0d", cycle, syn_job_slot);
      if (dut.engine_add_valid)
        $display(
            "%0d write line %0d slot %0d pos %0d",
            cycle,
            dut.engine_add_line,
            dut.engine_add_slot,
            dut.engine_add_pos
        );
      if (rx_beat_valid[0] && rx_beat_first[0])
        $display(
            "%0d ring0 first alloc %0d full %0d serial %0d",
            cycle,
            dut.g_line[0].u_ring.alloc_ptr,
            dut.g_line[0].u_ring.table_full,
            dut.g_line[0].u_ring.pkt_serial
        );
      if (dut.g_line[0].u_ring.hq_pop)
        $display(
            "%0d ring0 hdr pop ptr %0d serial %0d pair %0d",
            cycle,
            dut.g_line[0].u_ring.hdr_ptr,
            dut.g_line[0].u_ring.hdr_serial,
            dut.g_line[0].u_ring.hdr_pair
        );
      if (dut.g_line[0].u_ring.rel_ready)
        $display("%0d ring0 release %0d", cycle, dut.g_line[0].u_ring.rel_ptr);
      if (dut.fin_valid) $display("%0d fin ch %0d blk %0d", cycle, dut.fin_channel, dut.fin_block);
    end
  end

  // EVENT COUNTS
  int ev_total[EV_N];
  int fails = 0;
  int overruns = 0;
  int untracked = 0;
  always @(posedge clk) begin
    if (rst_n) begin
      overruns += int'(|dut.g_line[0].u_ring.hit) + int'(|dut.g_line[1].u_ring.hit) +
          int'(|dut.g_line[2].u_ring.hit);
      for (int l = 0; l < LINES; l++) begin
        if (rx_beat_valid[l] && rx_beat_first[l]) begin
          case (l)
            0: untracked += int'(dut.g_line[0].u_ring.table_full);
            1: untracked += int'(dut.g_line[1].u_ring.table_full);
            default: untracked += int'(dut.g_line[2].u_ring.table_full);
          endcase
        end
      end
      for (int e = 0; e < EV_N; e++) ev_total[e] += int'(syn_event[e*3+:3]);
      if (syn_fail_valid) fails++;
    end
  end

  initial begin
    string dir;
    if (!$value$plusargs("vectors=%s", dir)) $fatal(1, "+vectors= missing");
    for (int e = 0; e < EV_N; e++) ev_total[e] = 0;
    rx_beat_valid = '0;
    rx_hdr_valid = '0;
    rx_fc_valid = '0;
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
    fix_syn_rd_valid = 1'b0;
    fix_syn_rd_slot = '0;
    fix_syn_rd_word = '0;
    fix_slot_done_valid = 1'b0;
    fix_slot_done_slot = '0;
    sus_wr_ready = 1'b0;
    sus_done_valid = 1'b0;
    sus_done_row = '0;
    sus_done_ok = 1'b0;
    stress = $test$plusargs("stress");
    trace = $test$plusargs("trace");
    void'($value$plusargs("clear_at=%d", clear_at));
    void'($value$plusargs("reset_at=%d", reset_at));
    if (stress) begin
      chan_fec = (64'd1 << 1) | (64'd1 << 5) | (64'd1 << 9);
      fec_b = 8'd3;
    end
    void'($value$plusargs("chan_fec=%h", chan_fec));
    void'($value$plusargs("fec_b=%h", fec_b));
    if (stress) begin
      dump_fd = $fopen({dir, "/dump.txt"}, "w");
      if (dump_fd == 0) $fatal(1, "cannot open dump.txt");
    end
    load(dir);
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    wait (next_record == record_count);
    repeat (4000) @(posedge clk);

    if (trace) begin
      $display(
          "ring 0 valid %b hdr %b fc %b dec %b added %b done %b stop %b dead %b evt %b sus %b ptr a%0d h%0d f%0d e%0d c%0d r%0d run %0d",
          dut.g_line[0].u_ring.e_valid, dut.g_line[0].u_ring.e_hdr, dut.g_line[0].u_ring.e_fc,
          dut.g_line[0].u_ring.e_decided, dut.g_line[0].u_ring.e_added, dut.g_line[0].u_ring.e_done,
          dut.g_line[0].u_ring.e_stopped, dut.g_line[0].u_ring.e_dead, dut.g_line[0].u_ring.e_evt,
          dut.g_line[0].u_ring.e_sus, dut.g_line[0].u_ring.alloc_ptr, dut.g_line[0].u_ring.hdr_ptr,
          dut.g_line[0].u_ring.fc_ptr, dut.g_line[0].u_ring.evt_ptr, dut.g_line[0].u_ring.cur_ptr,
          dut.g_line[0].u_ring.rel_ptr, dut.g_line[0].u_ring.cur_run);
      $display("sus state %0d line %0d entry %0d step %0d", dut.u_sus.state, dut.u_sus.line,
               dut.u_sus.entry, dut.u_sus.step);
    end
    if (stress) begin
      $fwrite(dump_fd, "E");
      for (int e = 0; e < EV_N; e++) $fwrite(dump_fd, " %0d", ev_total[e]);
      $fwrite(dump_fd, " %0d\n", fails);
      $fdisplay(dump_fd, "B %h", fec_busy);
      $fclose(dump_fd);
    end else begin
      if (jobs_seen != job_count) begin
        $display("ERROR %0d jobs seen, %0d expected", jobs_seen, job_count);
        errors++;
      end
      if (rows_seen != row_count) begin
        $display("ERROR %0d rows seen, %0d expected", rows_seen, row_count);
        errors++;
      end
      if (ev_total[2] != exp_end[0] || ev_total[3] != exp_end[1] || ev_total[1] != exp_end[2] ||
          ev_total[0] != exp_end[3] || fails != exp_end[4]) begin
        $display("ERROR events: shortage %0d complete %0d fast %0d slow %0d fail %0d", ev_total[0],
                 ev_total[1], ev_total[2], ev_total[3], fails);
        errors++;
      end
      if (fec_busy !== exp_end[5]) begin
        $display("ERROR fec_busy %h", fec_busy);
        errors++;
      end
    end
    $display("ring overruns %0d, packets with no record %0d", overruns, untracked);
    $display("worst freeze latency %0d cycles", worst_latency);
    if (worst_latency > 11) begin
      $display("ERROR freeze latency %0d over the 11 cycles of the budget", worst_latency);
      errors++;
    end
    if (errors == 0) $display("TEST PASS");
    else $display("TEST FAIL (%0d errors)", errors);
    $finish;
  end

endmodule
