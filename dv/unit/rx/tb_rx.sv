module tb_rx;

  `include "hfh_defs.vh"

  localparam int LAT = 3;
  localparam longint TIME_BASE = 64'h0123_4567_89ab_0000;
  localparam longint TIME_STEP = 64'h0000_0000_0002_c71c;

  // CLOCK, RESET, TIME
  logic   clk = 1'b0;
  logic   rst_n = 1'b1;  // falls at time 1 so the asynchronous reset sees an edge
  logic   clear = 1'b0;
  logic   enable = 1'b1;
  longint cyc = 0;

  always #5 clk = ~clk;
  always @(posedge clk) cyc <= cyc + 1;

  wire [63:0] time_now = TIME_BASE + cyc * TIME_STEP;

  // STIMULUS SIGNALS
  logic [63:0] tdata = '0;
  logic [7:0] tkeep = '0;
  logic tlast = 1'b0;
  logic tuser = 1'b0;
  logic tvalid = 1'b0;
  logic radio = 1'b0;

  logic [64*32-1:0] tbl_addr = '0;
  logic [64*16-1:0] tbl_port = '0;
  logic [63:0] tbl_valid = '0;
  logic [64*3-1:0] chan_prof = '0;
  logic [8*HFH_PROF_W-1:0] prof = '0;

  // DEVICES: LINE A AND RADIO LINE
  wire tready_a, tready_r;
  wire beat_valid_a, beat_valid_r, beat_first_a, beat_first_r, beat_last_a, beat_last_r;
  wire [63:0] beat_data_a, beat_data_r;
  wire [7:0] beat_keep_a, beat_keep_r;
  wire hdr_valid_a, hdr_valid_r;
  wire [2:0] hdr_kind_a, hdr_kind_r;
  wire [5:0] hdr_channel_a, hdr_channel_r;
  wire [79:0] hdr_session_a, hdr_session_r;
  wire [63:0] hdr_seq_a, hdr_seq_r, hdr_time_a, hdr_time_r;
  wire [15:0] hdr_count_a, hdr_count_r;
  wire [10:0] hdr_plen_a, hdr_plen_r;
  wire [2:0] hdr_poff_a, hdr_poff_r;
  wire [3:0] hdr_tag_a, hdr_tag_r, fc_tag_a, fc_tag_r;
  wire [31:0] hdr_fec_a, hdr_fec_r;
  wire fc_valid_a, fc_valid_r, fc_bad_a, fc_bad_r;
  wire [HFH_RX_EV_N-1:0] event_a, event_r;

  hfh_rx #(
      .LINE (0),
      .RADIO(0)
  ) u_rx_a (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (clear),
      .quiesce       (1'b0),
      .enable        (enable),
      .s_tdata       (tdata),
      .s_tkeep       (tkeep),
      .s_tlast       (tlast),
      .s_tuser       (tuser),
      .s_tvalid      (tvalid && !radio),
      .s_tready      (tready_a),
      .tbl_addr      (tbl_addr),
      .tbl_port      (tbl_port),
      .tbl_valid     (tbl_valid),
      .chan_prof     (chan_prof),
      .prof          (prof),
      .time_now      (time_now),
      .rx_beat_valid (beat_valid_a),
      .rx_beat_data  (beat_data_a),
      .rx_beat_keep  (beat_keep_a),
      .rx_beat_first (beat_first_a),
      .rx_beat_last  (beat_last_a),
      .rx_hdr_valid  (hdr_valid_a),
      .rx_hdr_kind   (hdr_kind_a),
      .rx_hdr_channel(hdr_channel_a),
      .rx_hdr_session(hdr_session_a),
      .rx_hdr_seq    (hdr_seq_a),
      .rx_hdr_count  (hdr_count_a),
      .rx_hdr_plen   (hdr_plen_a),
      .rx_hdr_poff   (hdr_poff_a),
      .rx_hdr_time   (hdr_time_a),
      .rx_hdr_tag    (hdr_tag_a),
      .rx_hdr_fec    (hdr_fec_a),
      .rx_fc_valid   (fc_valid_a),
      .rx_fc_bad     (fc_bad_a),
      .rx_fc_tag     (fc_tag_a),
      .rx_event      (event_a),
      .rx_settled    ()
  );

  hfh_rx #(
      .LINE (2),
      .RADIO(1)
  ) u_rx_r (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (clear),
      .quiesce       (1'b0),
      .enable        (enable),
      .s_tdata       (tdata),
      .s_tkeep       (tkeep),
      .s_tlast       (tlast),
      .s_tuser       (tuser),
      .s_tvalid      (tvalid && radio),
      .s_tready      (tready_r),
      .tbl_addr      (tbl_addr),
      .tbl_port      (tbl_port),
      .tbl_valid     (tbl_valid),
      .chan_prof     (chan_prof),
      .prof          (prof),
      .time_now      (time_now),
      .rx_beat_valid (beat_valid_r),
      .rx_beat_data  (beat_data_r),
      .rx_beat_keep  (beat_keep_r),
      .rx_beat_first (beat_first_r),
      .rx_beat_last  (beat_last_r),
      .rx_hdr_valid  (hdr_valid_r),
      .rx_hdr_kind   (hdr_kind_r),
      .rx_hdr_channel(hdr_channel_r),
      .rx_hdr_session(hdr_session_r),
      .rx_hdr_seq    (hdr_seq_r),
      .rx_hdr_count  (hdr_count_r),
      .rx_hdr_plen   (hdr_plen_r),
      .rx_hdr_poff   (hdr_poff_r),
      .rx_hdr_time   (hdr_time_r),
      .rx_hdr_tag    (hdr_tag_r),
      .rx_hdr_fec    (hdr_fec_r),
      .rx_fc_valid   (fc_valid_r),
      .rx_fc_bad     (fc_bad_r),
      .rx_fc_tag     (fc_tag_r),
      .rx_event      (event_r),
      .rx_settled    ()
  );

  // Selected device
  wire tready = radio ? tready_r : tready_a;
  wire beat_valid = radio ? beat_valid_r : beat_valid_a;
  wire [63:0] beat_data = radio ? beat_data_r : beat_data_a;
  wire [7:0] beat_keep = radio ? beat_keep_r : beat_keep_a;
  wire beat_first = radio ? beat_first_r : beat_first_a;
  wire beat_last = radio ? beat_last_r : beat_last_a;
  wire hdr_valid = radio ? hdr_valid_r : hdr_valid_a;
  wire [2:0] hdr_kind = radio ? hdr_kind_r : hdr_kind_a;
  wire [5:0] hdr_channel = radio ? hdr_channel_r : hdr_channel_a;
  wire [79:0] hdr_session = radio ? hdr_session_r : hdr_session_a;
  wire [63:0] hdr_seq = radio ? hdr_seq_r : hdr_seq_a;
  wire [15:0] hdr_count = radio ? hdr_count_r : hdr_count_a;
  wire [10:0] hdr_plen = radio ? hdr_plen_r : hdr_plen_a;
  wire [2:0] hdr_poff = radio ? hdr_poff_r : hdr_poff_a;
  wire [63:0] hdr_time = radio ? hdr_time_r : hdr_time_a;
  wire [3:0] hdr_tag = radio ? hdr_tag_r : hdr_tag_a;
  wire [31:0] hdr_fec = radio ? hdr_fec_r : hdr_fec_a;
  wire fc_valid = radio ? fc_valid_r : fc_valid_a;
  wire fc_bad = radio ? fc_bad_r : fc_bad_a;
  wire [3:0] fc_tag = radio ? fc_tag_r : fc_tag_a;
  wire [HFH_RX_EV_N-1:0] rx_event = radio ? event_r : event_a;

  // EXPECTED RECORDS
  typedef struct {
    int fid;
    int decision;
    int kind;
    int channel;
    logic [79:0] session;
    logic [63:0] seq;
    logic [15:0] count;
    int plen;
    int poff;
    int tag;
    logic [31:0] fec;
  } hdr_t;

  typedef struct {
    int fid;
    int beat;
    int bad;
    int tag;
  } fc_t;

  typedef struct {
    int fid;
    int beat;
  } beat_t;

  hdr_t exp_hdr[$];
  fc_t exp_fc[$];
  beat_t exp_beat[$];
  int first_beat[int];
  int last_beat[int];
  longint exp_count[HFH_RX_EV_N];
  longint got_count[HFH_RX_EV_N];
  byte frame_bytes[int][$];
  longint handshake[int][int];

  int errors = 0;
  int headers = 0;
  int checks = 0;
  int beats = 0;
  int cur_fid = -1;
  int cur_beat = 0;
  string dir;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cyc, msg);
  endfunction

  // MONITOR
  always @(posedge clk) begin
    if (tvalid && tready) handshake[cur_fid][cur_beat] = cyc;

    if (rst_n && beat_valid) begin
      beats++;
      if (exp_beat.size() == 0) fail("unexpected beat");
      else begin
        beat_t e;
        logic [63:0] data;
        logic [7:0] keep;
        e = exp_beat.pop_front();
        data = '0;
        keep = '0;
        for (int i = 0; i < 8; i++) begin
          if (e.beat * 8 + i < frame_bytes[e.fid].size()) begin
            data[i*8+:8] = frame_bytes[e.fid][e.beat*8+i];
            keep[i] = 1'b1;
          end
        end
        if (cyc != handshake[e.fid][e.beat] + LAT)
          fail($sformatf(
               "frame %0d beat %0d passed at latency %0d",
               e.fid,
               e.beat,
               cyc - handshake[e.fid][e.beat]
               ));
        if (beat_keep !== keep || ((beat_data ^ data) & {{8{keep[7]}}, {8{keep[6]}}, {8{keep[5]}},
            {8{keep[4]}}, {8{keep[3]}}, {8{keep[2]}}, {8{keep[1]}}, {8{keep[0]}}}) != 0)
          fail($sformatf(
               "frame %0d beat %0d data %h keep %h, expected %h %h",
               e.fid,
               e.beat,
               beat_data,
               beat_keep,
               data,
               keep
               ));
        if (beat_first !== (e.beat == first_beat[e.fid]))
          fail($sformatf("frame %0d beat %0d first flag %b", e.fid, e.beat, beat_first));
        if (beat_last !== (e.beat == (frame_bytes[e.fid].size() - 1) / 8))
          fail($sformatf("frame %0d beat %0d last flag %b", e.fid, e.beat, beat_last));
      end
    end

    if (rst_n && hdr_valid) begin
      headers++;
      if (exp_hdr.size() == 0) fail("unexpected header record");
      else begin
        hdr_t   e;
        longint want;
        e = exp_hdr.pop_front();
        want = handshake[e.fid][e.decision] + LAT;
        if (cyc != want)
          fail($sformatf(
               "frame %0d header at cycle %0d, expected %0d (decision beat %0d)",
               e.fid,
               cyc,
               want,
               e.decision
               ));
        if (hdr_kind != e.kind[2:0] || hdr_channel != e.channel[5:0] || hdr_session != e.session ||
            hdr_seq != e.seq || hdr_count != e.count || hdr_plen != e.plen[10:0] ||
            hdr_poff != e.poff[2:0] || hdr_tag != e.tag[3:0] || hdr_fec != e.fec)
          fail($sformatf(
               {
                 "frame %0d header kind %0d ch %0d sess %h seq %h cnt %h plen %0d poff %0d",
                 " tag %0d fec %h, expected %0d %0d %h %h %h %0d %0d %0d %h"
               },
               e.fid,
               hdr_kind,
               hdr_channel,
               hdr_session,
               hdr_seq,
               hdr_count,
               hdr_plen,
               hdr_poff,
               hdr_tag,
               hdr_fec,
               e.kind,
               e.channel,
               e.session,
               e.seq,
               e.count,
               e.plen,
               e.poff,
               e.tag,
               e.fec
               ));
        if (hdr_time != TIME_BASE + handshake[e.fid][0] * TIME_STEP)
          fail($sformatf("frame %0d header time %h", e.fid, hdr_time));
      end
    end

    if (rst_n && fc_valid) begin
      checks++;
      if (exp_fc.size() == 0) fail("unexpected frame check");
      else begin
        fc_t e;
        longint want;
        e = exp_fc.pop_front();
        want = handshake[e.fid][e.beat] + LAT;
        if (cyc != want)
          fail($sformatf("frame %0d frame check at cycle %0d, expected %0d", e.fid, cyc, want));
        if (fc_bad != e.bad[0] || fc_tag != e.tag[3:0])
          fail($sformatf(
               "frame %0d frame check bad %b tag %0d, expected %0d %0d",
               e.fid,
               fc_bad,
               fc_tag,
               e.bad,
               e.tag
               ));
      end
    end

    if (rst_n) begin
      for (int i = 0; i < HFH_RX_EV_N; i++) got_count[i] += longint'(rx_event[i]);
    end
  end

  // FILES
  task automatic load_config();
    int fd, code, a, b, c, d;
    string line;
    logic [64:0] p;
    fd = $fopen({dir, "/cfg.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open cfg.txt");
    while ($fgets(
        line, fd
    )) begin
      if (line[0] == "T") begin
        code = $sscanf(line, "T %d %h %h %d", a, b, c, d);
        tbl_addr[a*32+:32] = b;
        tbl_port[a*16+:16] = c[15:0];
        tbl_valid[a] = d[0];
      end else if (line[0] == "C") begin
        code = $sscanf(line, "C %d %d", a, b);
        chan_prof[a*3+:3] = b[2:0];
      end else if (line[0] == "P") begin
        code = $sscanf(line, "P %d %h", a, p);
        prof[a*HFH_PROF_W+:HFH_PROF_W] = p;
      end
    end
    $fclose(fd);
  endtask

  task automatic load_expected();
    int fd, code;
    string line;
    hdr_t  h;
    fc_t   f;
    int fid, first, last;
    fd = $fopen({dir, "/exp_hdr.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open exp_hdr.txt");
    while ($fgets(
        line, fd
    )) begin
      code = $sscanf(
          line,
          "%d %d %d %d %h %h %h %d %d %d %h",
          h.fid,
          h.decision,
          h.kind,
          h.channel,
          h.session,
          h.seq,
          h.count,
          h.plen,
          h.poff,
          h.tag,
          h.fec
      );
      if (code == 11) exp_hdr.push_back(h);
    end
    $fclose(fd);
    fd = $fopen({dir, "/exp_fc.txt"}, "r");
    while ($fgets(
        line, fd
    )) begin
      code = $sscanf(line, "%d %d %d %d", f.fid, f.beat, f.bad, f.tag);
      if (code == 4) exp_fc.push_back(f);
    end
    $fclose(fd);
    fd = $fopen({dir, "/exp_beats.txt"}, "r");
    while ($fgets(
        line, fd
    )) begin
      code = $sscanf(line, "%d %d %d", fid, first, last);
      if (code == 3) begin
        first_beat[fid] = first;
        last_beat[fid]  = last;
        for (int b = first; b <= last; b++) exp_beat.push_back('{fid, b});
      end
    end
    $fclose(fd);
    fd = $fopen({dir, "/exp_cnt.txt"}, "r");
    for (int i = 0; i < HFH_RX_EV_N; i++) code = $fscanf(fd, "%d", exp_count[i]);
    $fclose(fd);
  endtask

  // DRIVER
  task automatic idle(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic do_reset(int cycles);
    #1 rst_n = 1'b0;
    idle(cycles);
    #1 rst_n = 1'b1;
  endtask

  task automatic send(int fid, int idle_cycles, int fcs, string gaps, string hex, string mode,
                      int cut_at, int cut_cycles);
    int n = hex.len() / 2;
    int nbeats = (n + 7) / 8;
    frame_bytes[fid] = {};
    for (int i = 0; i < n; i++)
      frame_bytes[fid].push_back(byte'(hex.substr(2 * i, 2 * i + 1).atohex()));
    idle(idle_cycles);
    for (int b = 0; b < nbeats; b++) begin
      idle(gaps[b] - "0");
      cur_fid  = fid;
      cur_beat = b;
      #1;
      for (int i = 0; i < 8; i++) begin
        tdata[i*8+:8] = (b * 8 + i < n) ? frame_bytes[fid][b*8+i] : 8'h00;
        tkeep[i] = b * 8 + i < n;
      end
      tlast  = b == nbeats - 1;
      tuser  = (b == nbeats - 1) && fcs != 0;
      tvalid = 1'b1;
      do @(posedge clk); while (!tready);
      #1 tvalid = 1'b0;
      tlast = 1'b0;
      tuser = 1'b0;
      if (mode == "C" && b == cut_at) begin
        clear = 1'b1;
        idle(cut_cycles);
        #1 clear = 1'b0;
      end else if (mode == "E" && b == cut_at) begin
        enable = cut_cycles != 0;
      end else if (mode == "R" && b == cut_at) begin
        rst_n = 1'b0;
        idle(cut_cycles);
        #1 rst_n = 1'b1;
        break;
      end
    end
  endtask

  task automatic run_stimulus();
    int fd, code, fid, idle_cycles, fcs, at, cycles, value;
    string line, gaps, hex, mode;
    fd = $fopen({dir, "/stim.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open stim.txt");
    while ($fgets(
        line, fd
    )) begin
      if (line[0] == "F") begin
        code = $sscanf(line, "F %d %d %d %s %s", fid, idle_cycles, fcs, gaps, hex);
        send(fid, idle_cycles, fcs, gaps, hex, "-", 0, 0);
      end else if (line[0] == "X") begin
        code = $sscanf(line, "X %s %d %d %d %d %d %s %s", mode, fid, at, cycles, idle_cycles, fcs,
                       gaps, hex);
        send(fid, idle_cycles, fcs, gaps, hex, mode, at, cycles);
      end else if (line[0] == "E") begin
        code = $sscanf(line, "E %d", value);
        idle(4);
        #1 enable = value[0];
      end
    end
    $fclose(fd);
  endtask

  // PATH COVERAGE
  // Headers decided with the encoder output directly, with the short field path, and
  // with the fields taken in stage 1.
  int path_direct = 0;
  int path_short = 0;
  int path_known = 0;

  always @(posedge clk) begin
    if (!radio && u_rx_a.decide_now) begin
      if (!u_rx_a.lk_ready_q) path_direct++;
      else if (!u_rx_a.g_short.known_s2) path_short++;
      else path_known++;
    end
    if (radio && u_rx_r.decide_now) path_known++;
  end

  // WATCHDOG
  longint max_cycles = 2000000;

  always @(posedge clk) begin
    if (cyc > max_cycles) begin
      $display("TEST FAIL watchdog at cycle %0d", cyc);
      $finish;
    end
  end

  initial begin
    int r;
    if (!$value$plusargs("dir=%s", dir)) $fatal(1, "+dir= missing");
    if ($value$plusargs("radio=%d", r)) radio = r[0];
    void'($value$plusargs("max_cycles=%d", max_cycles));
    #1 rst_n = 1'b0;
    load_config();
    load_expected();
    idle(5);
    #1 rst_n = 1'b1;
    idle(3);
    run_stimulus();
    idle(40);
    if (exp_hdr.size() != 0) fail($sformatf("%0d header records missing", exp_hdr.size()));
    if (exp_fc.size() != 0) fail($sformatf("%0d frame checks missing", exp_fc.size()));
    if (exp_beat.size() != 0) fail($sformatf("%0d beats missing", exp_beat.size()));
    for (int i = 0; i < HFH_RX_EV_N; i++) begin
      if (got_count[i] != exp_count[i])
        fail($sformatf("counter %0d is %0d, expected %0d", i, got_count[i], exp_count[i]));
    end
    $display("%0d beats, %0d header records, %0d frame checks, %0d cycles", beats, headers, checks,
             cyc);
    $display("decisions: %0d from the encoder, %0d short fields, %0d stage 1 fields", path_direct,
             path_short, path_known);
    if (errors == 0) $display("TEST PASS");
    else $display("TEST FAIL %0d errors", errors);
    $finish;
  end

endmodule
