// Designer smoke test of hfh_hold_store with a scoreboard in the testbench.

module tb_hold_store;

  localparam int G = 5;
  localparam int HANDLES = 1024;
  localparam int MAX_BEATS = 192;
  localparam int ROWS = 64;
  localparam int ROW_BEATS = 185;

  // Handle states
  localparam int H_IDLE = 0;
  localparam int H_WRITING = 1;
  localparam int H_STORED = 2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic clear = 1'b0;

  always #1 clk = ~clk;

  // DUT PORTS
  logic [   G-1:0] src_beat_valid;
  logic [G*64-1:0] src_beat_data;
  logic [ G*8-1:0] src_beat_keep;
  logic [   G-1:0] src_beat_first;
  logic [   G-1:0] src_beat_last;
  logic            fix_beat_ready;
  logic [   G-1:0] src_dec_valid;
  logic [   G-1:0] src_dec_keep;
  logic [G*10-1:0] src_dec_handle;
  logic            st_done_valid;
  logic [     9:0] st_done_handle;
  logic            st_done_ok;
  logic [     7:0] st_done_beats;
  logic            st_free_valid;
  logic            st_free_ready;
  logic [     9:0] st_free_handle;
  logic            st_rel_valid;
  logic            st_rel_ready;
  logic [     9:0] st_rel_handle;
  logic            st_rel_first;
  logic            hold_beat_valid;
  logic            hold_beat_ready;
  logic [    63:0] hold_beat_data;
  logic [     7:0] hold_beat_keep;
  logic            hold_beat_first;
  logic            hold_beat_last;
  logic            sus_wr_valid;
  logic            sus_wr_ready;
  logic [     5:0] sus_wr_row;
  logic [    63:0] sus_wr_data;
  logic            sus_wr_last;
  logic            sus_done_valid;
  logic [     5:0] sus_done_row;
  logic            sus_done_ok;
  logic            sus_free_valid;
  logic [     5:0] sus_free_row;
  logic            sus_rd_valid;
  logic            sus_rd_ready;
  logic [     5:0] sus_rd_row;
  logic [     5:0] sus_rd_word;
  logic            sus_rsp_valid;
  logic [   255:0] sus_rsp_data;
  logic [    13:0] hold_free_words;

  hfh_hold_store u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (clear),
      .src_beat_valid (src_beat_valid),
      .src_beat_data  (src_beat_data),
      .src_beat_keep  (src_beat_keep),
      .src_beat_first (src_beat_first),
      .src_beat_last  (src_beat_last),
      .fix_beat_ready (fix_beat_ready),
      .src_dec_valid  (src_dec_valid),
      .src_dec_keep   (src_dec_keep),
      .src_dec_handle (src_dec_handle),
      .st_done_valid  (st_done_valid),
      .st_done_handle (st_done_handle),
      .st_done_ok     (st_done_ok),
      .st_done_beats  (st_done_beats),
      .st_free_valid  (st_free_valid),
      .st_free_ready  (st_free_ready),
      .st_free_handle (st_free_handle),
      .st_rel_valid   (st_rel_valid),
      .st_rel_ready   (st_rel_ready),
      .st_rel_handle  (st_rel_handle),
      .st_rel_first   (st_rel_first),
      .hold_beat_valid(hold_beat_valid),
      .hold_beat_ready(hold_beat_ready),
      .hold_beat_data (hold_beat_data),
      .hold_beat_keep (hold_beat_keep),
      .hold_beat_first(hold_beat_first),
      .hold_beat_last (hold_beat_last),
      .sus_wr_valid   (sus_wr_valid),
      .sus_wr_ready   (sus_wr_ready),
      .sus_wr_row     (sus_wr_row),
      .sus_wr_data    (sus_wr_data),
      .sus_wr_last    (sus_wr_last),
      .sus_done_valid (sus_done_valid),
      .sus_done_row   (sus_done_row),
      .sus_done_ok    (sus_done_ok),
      .sus_free_valid (sus_free_valid),
      .sus_free_row   (sus_free_row),
      .sus_rd_valid   (sus_rd_valid),
      .sus_rd_ready   (sus_rd_ready),
      .sus_rd_row     (sus_rd_row),
      .sus_rd_word    (sus_rd_word),
      .sus_rsp_valid  (sus_rsp_valid),
      .sus_rsp_data   (sus_rsp_data),
      .hold_free_words(hold_free_words)
  );

  // ---------------------------------------------------------------------------------------
  // SCOREBOARD STATE
  // ---------------------------------------------------------------------------------------

  int errors = 0;
  longint cycle = 0;
  bit traffic = 1'b0;  // sources start packets
  bit filling = 1'b0;  // stored packets are not freed
  bit early_release = 1'b1;
  bit only_fix = 1'b0;  // directed release timing: maximum packets on the fix source
  bit ready_full = 1'b0;
  longint rel_at[HANDLES];
  longint first_at[HANDLES];
  longint last_at[HANDLES];

  logic [63:0] hbeats[HANDLES][MAX_BEATS];
  int hlen[HANDLES];
  logic [7:0] hkeep[HANDLES];
  int hstate[HANDLES];
  bit hreleasing[HANDLES];  // a release is queued or running
  bit hfreed[HANDLES];  // st_free requested
  bit hfree_acc[HANDLES];  // st_free accepted
  bit hfailed[HANDLES];  // st_done with ok 0
  bit hdone[HANDLES];  // st_done seen

  int pool[$];
  int rel_q[$];
  int free_q[$];
  int exp_q[$];
  int stored[$];  // kept for the fill phase
  int reuse_q[$];
  longint reuse_at[$];

  int packets = 0;
  int released = 0;
  int beats_checked = 0;
  int fails = 0;
  int rows_done = 0;
  int terminated = 0;
  int words_checked = 0;

  task automatic fail(string text);
    errors++;
    if (errors < 20) $display("ERROR at cycle %0d: %s", cycle, text);
  endtask

  task automatic reset_board();
    pool.delete();
    rel_q.delete();
    free_q.delete();
    exp_q.delete();
    stored.delete();
    reuse_q.delete();
    reuse_at.delete();
    for (int h = 0; h < HANDLES; h++) begin
      pool.push_back(h);
      hstate[h] = H_IDLE;
      hreleasing[h] = 1'b0;
      hfreed[h] = 1'b0;
      hfree_acc[h] = 1'b0;
      hfailed[h] = 1'b0;
      hdone[h] = 1'b0;
    end
    pool.shuffle();
  endtask

  // A handle goes back to the pool once it is done, no longer read and freed (a failed
  // handle needs no free unless one was asked for).
  task automatic try_retire(int h);
    if (hstate[h] != H_IDLE && hdone[h] && !hreleasing[h] &&
        (hfree_acc[h] || (hfailed[h] && !hfreed[h])))
      retire(h);
  endtask

  task automatic retire(int h);
    hstate[h] = H_IDLE;
    reuse_q.push_back(h);
    reuse_at.push_back(cycle + 8);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    while (reuse_q.size() != 0 && reuse_at[0] <= cycle) begin
      pool.push_back(reuse_q.pop_front());
      void'(reuse_at.pop_front());
    end
  end

  // ---------------------------------------------------------------------------------------
  // SOURCES
  // ---------------------------------------------------------------------------------------

  typedef struct {
    int     handle;
    bit     keep;
    longint due;
  } dec_t;

  dec_t        dec_q     [G] [$];
  int          s_len     [G];
  int          s_idx     [G];
  int          s_handle  [G];
  bit          s_keep    [G];
  int          s_wait    [G];
  logic [63:0] s_data    [G];
  logic [ 7:0] s_lkeep   [G];

  bit          fix_taken;

  always @(posedge clk) fix_taken <= src_beat_valid[4] && fix_beat_ready;

  function automatic logic [7:0] keep_of(int bytes);
    return 8'((9'h1 << bytes) - 1);
  endfunction

  task automatic start_packet(int g);
    dec_t d;
    int   len;
    int   pick = $urandom_range(99);
    len = (pick < 10 || only_fix) ?
        MAX_BEATS : (pick < 30) ? $urandom_range(1, 4) : $urandom_range(3, 120);
    s_len[g] = len;
    s_idx[g] = 0;
    s_keep[g] = ($urandom_range(99) < 85) && (pool.size() != 0);
    s_handle[g] = s_keep[g] ? pool.pop_front() : 0;
    s_lkeep[g] = keep_of($urandom_range(1, 8));
    if (s_keep[g]) begin
      hlen[s_handle[g]] = len;
      hkeep[s_handle[g]] = s_lkeep[g];
      hstate[s_handle[g]] = H_WRITING;
      hdone[s_handle[g]] = 1'b0;
      hfreed[s_handle[g]] = 1'b0;
      hfree_acc[s_handle[g]] = 1'b0;
      hfailed[s_handle[g]] = 1'b0;
      hreleasing[s_handle[g]] = 1'b0;
    end
    d.handle = s_handle[g];
    d.keep = s_keep[g];
    d.due = cycle + $urandom_range(0, 2 * len + 3);
    // Some decisions come before the packet's first beat.
    if ($urandom_range(99) < 15) begin
      d.due = cycle;
      s_wait[g] = $urandom_range(1, 6);
    end
    dec_q[g].push_back(d);
    packets++;
  endtask

  // Lines 0 to 3 send a beat every 2 or 3 cycles and cannot be stalled. The fix source
  // holds its beat until fix_beat_ready.
  always @(negedge clk) begin
    for (int g = 0; g < G; g++) begin
      bit hold;
      hold = (g == 4) && src_beat_valid[g] && !fix_taken;
      if (!rst_n || clear) begin
        src_beat_valid[g] = 1'b0;
        s_len[g] = 0;
        s_wait[g] = 0;
      end else if (!hold) begin
        src_beat_valid[g] = 1'b0;
        if (s_wait[g] > 0) begin
          s_wait[g]--;
        end else begin
          if (s_len[g] == 0 && traffic && (!only_fix || g == 4)) start_packet(g);
          if (s_len[g] != 0 && s_wait[g] == 0) begin
            logic [63:0] data;
            data = {$urandom, $urandom};
            src_beat_valid[g] = (g == 4) ? ($urandom_range(99) < 80) : 1'b1;
            if (src_beat_valid[g]) begin
              bit last;
              last = (s_idx[g] == s_len[g] - 1);
              src_beat_data[g*64+:64] = data;
              src_beat_keep[g*8+:8] = last ? s_lkeep[g] : 8'hFF;
              src_beat_first[g] = (s_idx[g] == 0);
              src_beat_last[g] = last;
              if (s_keep[g]) hbeats[s_handle[g]][s_idx[g]] = data;
              s_idx[g]++;
              if (last) begin
                s_len[g]  = 0;
                s_wait[g] = (g == 4) ? $urandom_range(0, 3) : $urandom_range(6, 20);
              end else begin
                s_wait[g] = (g == 4) ? 0 : $urandom_range(1, 2);
              end
            end
          end
        end
      end
    end
  end

  // Decisions in packet order, one per cycle per source
  always @(negedge clk) begin
    src_dec_valid = '0;
    if (rst_n && !clear) begin
      for (int g = 0; g < G; g++) begin
        if (dec_q[g].size() != 0 && dec_q[g][0].due <= cycle) begin
          dec_t d;
          d = dec_q[g].pop_front();
          src_dec_valid[g] = 1'b1;
          src_dec_keep[g] = d.keep;
          src_dec_handle[g*10+:10] = 10'(d.handle);
          if (d.keep && early_release && !hreleasing[d.handle] && $urandom_range(99) < 25) begin
            hreleasing[d.handle] = 1'b1;
            rel_q.push_back(d.handle);
          end else if (d.keep && early_release && $urandom_range(99) < 5) begin
            hfreed[d.handle] = 1'b1;
            free_q.push_back(d.handle);
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // DONE, RELEASE AND FREE
  // ---------------------------------------------------------------------------------------

  always @(posedge clk) begin
    if (rst_n && !clear && st_done_valid) begin
      int h;
      h = int'(st_done_handle);
      if (hstate[h] != H_WRITING || hdone[h]) fail($sformatf("st_done for handle %0d", h));
      if (st_done_beats != 8'(hlen[h]))
        fail($sformatf("handle %0d done with %0d beats, sent %0d", h, st_done_beats, hlen[h]));
      hdone[h] = 1'b1;
      if (!st_done_ok) begin
        fails++;
        if (!filling)
          fail($sformatf("handle %0d not stored with %0d words free", h, hold_free_words));
        hfailed[h] = 1'b1;
        try_retire(h);
      end else begin
        hstate[h] = H_STORED;
        if (hfreed[h]) begin
          try_retire(h);
        end else if (!hreleasing[h]) begin
          if (filling || $urandom_range(99) < 50) begin
            stored.push_back(h);
          end else begin
            hreleasing[h] = 1'b1;
            rel_q.push_back(h);
          end
        end
      end
    end
  end

  always @(negedge clk) begin
    if (!rst_n || clear) begin
      st_rel_valid  = 1'b0;
      st_free_valid = 1'b0;
    end else begin
      if (!st_rel_valid && rel_q.size() != 0 && $urandom_range(99) < 50) begin
        st_rel_valid  = 1'b1;
        st_rel_handle = 10'(rel_q[0]);
      end
      if (!st_free_valid && free_q.size() != 0) begin
        st_free_valid  = 1'b1;
        st_free_handle = 10'(free_q[0]);
      end
      hold_beat_ready = ready_full || ($urandom_range(99) < 90);
    end
  end

  always @(posedge clk) begin
    if (rst_n && !clear) begin
      if (st_rel_valid && st_rel_ready) begin
        rel_at[rel_q[0]] = cycle;
        exp_q.push_back(rel_q.pop_front());
        st_rel_valid <= 1'b0;
        released++;
      end
      if (st_free_valid && st_free_ready) begin
        int h;
        h = free_q.pop_front();
        st_free_valid <= 1'b0;
        hfree_acc[h] = 1'b1;
        try_retire(h);
      end
    end
  end

  // HOLD LANE
  int rx_idx = 0;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      rx_idx = 0;
    end else if (hold_beat_valid && hold_beat_ready) begin
      if (exp_q.size() == 0) begin
        fail("hold beat without a release");
      end else begin
        int h;
        bit last;
        h = exp_q[0];
        last = (rx_idx == hlen[h] - 1);
        if (hfailed[h] && hold_beat_last && hold_beat_keep == 8'h00) begin
          // A packet that failed while it was read ends with an empty beat.
          terminated++;
          last = 1'b1;
        end else if (hold_beat_data !== hbeats[h][rx_idx] || hold_beat_first !== (rx_idx == 0) ||
            hold_beat_last !== last || hold_beat_keep !== (last ? hkeep[h] : 8'hFF))
          fail($sformatf(
               "handle %0d beat %0d: %h %h f%b l%b, expected %h %h",
               h,
               rx_idx,
               hold_beat_data,
               hold_beat_keep,
               hold_beat_first,
               hold_beat_last,
               hbeats[h][rx_idx],
               last ? hkeep[h] : 8'hFF
               ));
        if (hold_beat_first) first_at[h] = cycle;
        if (hold_beat_last) last_at[h] = cycle;
        if (st_rel_first !== (hold_beat_first && hold_beat_valid && hold_beat_ready))
          fail("st_rel_first wrong");
        beats_checked++;
        rx_idx++;
        if (last) begin
          void'(exp_q.pop_front());
          rx_idx = 0;
          if (!filling && !hfreed[h] && !hfailed[h] && $urandom_range(99) < 10) begin
            rel_q.push_back(h);
          end else if (hfreed[h] || hfailed[h]) begin
            hreleasing[h] = 1'b0;
            try_retire(h);
          end else begin
            hreleasing[h] = 1'b0;
            if (filling) begin
              stored.push_back(h);
            end else begin
              hfreed[h] = 1'b1;
              free_q.push_back(h);
            end
          end
        end
      end
    end
  end

  // Stored packets are freed at random unless the store is being filled.
  always @(negedge clk) begin
    if (rst_n && !clear && !filling && stored.size() != 0 && $urandom_range(99) < 10) begin
      int h;
      h = stored.pop_front();
      hfreed[h] = 1'b1;
      free_q.push_back(h);
    end
  end

  // ---------------------------------------------------------------------------------------
  // SUSPECT ROWS
  // ---------------------------------------------------------------------------------------

  logic [63:0] rbeats     [ROWS]                                   [ROW_BEATS];
  int          rstate     [ROWS];  // 0 free, 1 writing, 2 stored
  int          w_row = -1;
  int          w_idx = 0;
  int          rd_exp_row [   $];
  int          rd_exp_word[   $];
  int          reads_left [ROWS];
  int          reads_out  [ROWS];  // accepted and not yet answered

  task automatic reset_rows();
    for (int r = 0; r < ROWS; r++) begin
      rstate[r] = 0;
      reads_left[r] = 0;
      reads_out[r] = 0;
    end
    w_row = -1;
    rd_exp_row.delete();
    rd_exp_word.delete();
  endtask

  always @(negedge clk) begin
    if (!rst_n || clear) begin
      sus_wr_valid   = 1'b0;
      sus_rd_valid   = 1'b0;
      sus_free_valid = 1'b0;
    end else begin
      sus_free_valid = 1'b0;

      // Row writes
      if (!sus_wr_valid) begin
        if (w_row < 0 && traffic && !only_fix) begin
          int r;
          r = $urandom_range(ROWS - 1);
          if (rstate[r] == 0) begin
            w_row = r;
            w_idx = 0;
            rstate[r] = 1;
          end
        end
        if (w_row >= 0 && $urandom_range(99) < 70) begin
          logic [63:0] data;
          data = {$urandom, $urandom};
          rbeats[w_row][w_idx] = data;
          sus_wr_valid = 1'b1;
          sus_wr_row = 6'(w_row);
          sus_wr_data = data;
          sus_wr_last = (w_idx == ROW_BEATS - 1);
        end
      end

      // Reads of stored rows, then the row is freed
      if (!sus_rd_valid) begin
        int r;
        r = $urandom_range(ROWS - 1);
        if (rstate[r] == 2 && reads_left[r] > 0) begin
          sus_rd_valid = 1'b1;
          sus_rd_row   = 6'(r);
          sus_rd_word  = 6'($urandom_range(46));
        end else if (rstate[r] == 2 && reads_left[r] == 0 && reads_out[r] == 0 && !filling) begin
          sus_free_valid = 1'b1;
          sus_free_row = 6'(r);
          rstate[r] = 3;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && !clear) begin
      if (sus_wr_valid && sus_wr_ready) begin
        w_idx++;
        if (sus_wr_last) w_row = -1;
        sus_wr_valid <= 1'b0;
      end
      if (sus_rd_valid && sus_rd_ready) begin
        sus_rd_valid <= 1'b0;
        rd_exp_row.push_back(int'(sus_rd_row));
        rd_exp_word.push_back(int'(sus_rd_word));
        reads_left[sus_rd_row]--;
        reads_out[sus_rd_row]++;
      end
      if (sus_free_valid) rstate[sus_free_row] = 0;
      if (sus_done_valid) begin
        if (rstate[sus_done_row] != 1) fail($sformatf("sus_done for row %0d", sus_done_row));
        if (sus_done_ok) begin
          rstate[sus_done_row] = 2;
          reads_left[sus_done_row] = $urandom_range(1, 12);
          rows_done++;
        end else begin
          if (!filling)
            fail($sformatf("row %0d dropped with %0d words free", sus_done_row, hold_free_words));
          rstate[sus_done_row] = 0;
        end
      end
      if (sus_rsp_valid) begin
        if (rd_exp_row.size() == 0) begin
          fail("suspect response without a read");
        end else begin
          int r;
          int w;
          logic [255:0] expect_word;
          r = rd_exp_row.pop_front();
          reads_out[r]--;
          w = rd_exp_word.pop_front();
          for (int b = 0; b < 4; b++) begin
            expect_word[b*64+:64] = (4 * w + b < ROW_BEATS) ? rbeats[r][4*w+b] : 64'd0;
          end
          if (w == 46) begin
            if (sus_rsp_data[47:0] !== expect_word[47:0]) fail($sformatf("row %0d word 46", r));
          end else if (sus_rsp_data !== expect_word) begin
            fail($sformatf("row %0d word %0d: %h, expected %h", r, w, sus_rsp_data, expect_word));
          end
          words_checked++;
        end
      end
    end
  end

  // Scoreboards restart with the datapath clear
  always @(posedge clk) begin
    if (clear) begin
      for (int g = 0; g < G; g++) dec_q[g].delete();
      reset_board();
      reset_rows();
    end
  end

  // ---------------------------------------------------------------------------------------
  // PHASES
  // ---------------------------------------------------------------------------------------

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic drain(int limit);
    int n = 0;
    traffic = 1'b0;
    while (n < limit && (s_len[0] + s_len[1] + s_len[2] + s_len[3] + s_len[4] != 0 ||
                         rel_q.size() != 0 || exp_q.size() != 0 || free_q.size() != 0 ||
                         w_row >= 0 || rd_exp_row.size() != 0)) begin
      @(posedge clk);
      n++;
    end
    if (n == limit) fail("traffic did not drain");
    wait_cycles(200);
  endtask

  task automatic free_everything();
    for (int r = 0; r < ROWS; r++) reads_left[r] = 0;
    filling = 1'b0;
    while (stored.size() != 0) begin
      int h;
      h = stored.pop_front();
      hfreed[h] = 1'b1;
      free_q.push_back(h);
    end
    drain(200000);
    // The row driver frees every stored row once its reads are answered.
    for (int n = 0; n < 100000; n++) begin
      int stored_rows = 0;
      for (int r = 0; r < ROWS; r++) stored_rows += (rstate[r] == 2);
      if (stored_rows == 0) break;
      @(posedge clk);
    end
    wait_cycles(500);
  endtask

  task automatic check_empty(string where);
    if (hold_free_words !== 14'd8192)
      fail($sformatf("%s: %0d free words, expected 8192", where, hold_free_words));
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    src_beat_valid = '0;
    src_dec_valid = '0;
    st_free_valid = 1'b0;
    st_rel_valid = 1'b0;
    hold_beat_ready = 1'b0;
    sus_wr_valid = 1'b0;
    sus_rd_valid = 1'b0;
    sus_free_valid = 1'b0;
    reset_board();
    reset_rows();
    for (int g = 0; g < G; g++) begin
      s_len[g]  = 0;
      s_wait[g] = 0;
    end

    wait_cycles(5);
    rst_n = 1'b1;
    wait_cycles(2);
    check_empty("after reset");

    // Normal traffic with releases that follow the writer
    traffic = 1'b1;
    wait_cycles(40000);
    drain(100000);
    free_everything();
    check_empty("after normal traffic");
    $display("normal: %0d packets, %0d released, %0d beats, %0d rows, %0d words", packets,
             released, beats_checked, rows_done, words_checked);

    // Fill the memory until packets and rows are refused
    filling = 1'b1;
    traffic = 1'b1;
    while (fails < 20 && cycle < 400000) @(posedge clk);
    if (fails < 20) fail("memory never filled");
    drain(100000);
    free_everything();
    check_empty("after fill");
    $display("fill: %0d packets refused, %0d ended early while read", fails, terminated);

    // Datapath clear in mid-traffic, traffic from the first cycle after it
    traffic = 1'b1;
    wait_cycles(3000);
    @(negedge clk);
    clear = 1'b1;
    wait_cycles(16);
    @(negedge clk);
    clear = 1'b0;
    @(posedge clk);
    check_empty("after clear");
    wait_cycles(20000);
    drain(100000);
    free_everything();
    check_empty("after traffic following clear");

    // Release timing: two stored packets of 192 beats, released back to back into a sink
    // that is always ready and with no line traffic.
    filling = 1'b1;
    early_release = 1'b0;
    only_fix = 1'b1;
    traffic = 1'b1;
    while (stored.size() < 2 && cycle < 2000000) @(posedge clk);
    traffic = 1'b0;
    drain(10000);
    ready_full = 1'b1;
    begin
      int first_h;
      int second_h;
      first_h = stored.pop_front();
      second_h = stored.pop_front();
      hreleasing[first_h] = 1'b1;
      hreleasing[second_h] = 1'b1;
      rel_q.push_back(first_h);
      rel_q.push_back(second_h);
      drain(10000);
      $display(
          "release: st_rel to first beat %0d cycles, first to last beat %0d cycles, gap to next release %0d cycles",
          first_at[first_h] - rel_at[first_h], last_at[first_h] - first_at[first_h],
          first_at[second_h] - last_at[first_h]);
      if (first_at[first_h] - rel_at[first_h] != 6)
        fail($sformatf("first beat %0d cycles after st_rel", first_at[first_h] - rel_at[first_h]));
      if (last_at[first_h] - first_at[first_h] != MAX_BEATS - 1 ||
          last_at[second_h] - first_at[second_h] != MAX_BEATS - 1)
        fail("release slower than one beat per cycle");
    end
    ready_full = 1'b0;
    only_fix   = 1'b0;
    free_everything();
    check_empty("after release timing");

    $display("total: %0d packets, %0d released, %0d beats checked, %0d suspect words", packets,
             released, beats_checked, words_checked);
    if (errors == 0) $display("TEST PASS");
    else $display("TEST FAIL with %0d errors", errors);
    $finish;
  end

endmodule
