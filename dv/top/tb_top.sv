`timescale 1ps / 1ps

module tb_top;

  localparam int ClockPeriod = 2778;  // ps, 360 MHz
  localparam int Lines = 4;

  // CLOCK AND CYCLE COUNT
  logic clk = 1'b0;
  always #(ClockPeriod / 2) clk = ~clk;

  longint unsigned cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // RUN OPTIONS
  string dir;
  int unsigned seed = 1;
  longint unsigned max_cycles = 1000000;
  int unsigned drain_cycles = 2000;
  int unsigned ready_delay = 3;         // rst_n rise to s_*_tready
  int unsigned apb_ready_delay = 2;     // rst_n rise to the first APB setup phase
  int unsigned clear_cycles = 16;
  bit stop_on_fail = 1'b0;

  initial begin
    if (!$value$plusargs("dir=%s", dir)) dir = "";
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("drain_cycles=%d", drain_cycles));
    void'($value$plusargs("ready_delay=%d", ready_delay));
    void'($value$plusargs("apb_ready_delay=%d", apb_ready_delay));
    void'($value$plusargs("clear_cycles=%d", clear_cycles));
    stop_on_fail = $test$plusargs("stop_on_fail");
    void'($urandom(seed));
  end

  // STATUS
  string fail_reason = "";
  int unsigned fail_count = 0;
  bit finishing = 1'b0;

  function automatic void write_status(string text);
    int fd;
    fd = $fopen({dir, "/tb_status.txt"}, "w");
    if (fd != 0) begin
      $fdisplay(fd, "%s", text);
      $fclose(fd);
    end
  endfunction

  // Every check reports through here. The first reason is kept for tb_status.txt.
  function automatic void fail(string reason);
    fail_count++;
    if (fail_count <= 20) $display("[%0d] TB FAIL: %s", cycle, reason);
    if (fail_reason == "") begin
      fail_reason = reason;
      write_status($sformatf("FAIL cycle %0d: %s", cycle, reason));
    end
  endfunction

  initial begin
    #1;
    if (dir == "") begin
      $display("TB FAIL: +dir= is missing");
      $fatal(1, "no run directory");
    end
    write_status("FAIL simulation did not finish");
  end

  // DUT PORTS
  logic rst_n;

  logic [63:0] line_tdata [Lines];
  logic [ 7:0] line_tkeep [Lines];
  logic        line_tlast [Lines];
  logic        line_tuser [Lines];
  logic        line_tvalid[Lines];
  logic        line_tready[Lines];

  logic [ 63:0] m_msg_tdata;
  logic [  7:0] m_msg_tkeep;
  logic         m_msg_tlast;
  logic [  2:0] m_msg_tid;
  logic [137:0] m_msg_tuser;
  logic         m_msg_tvalid;
  logic         m_msg_tready;

  logic [63:0] m_req_tdata;
  logic [ 7:0] m_req_tkeep;
  logic        m_req_tlast;
  logic        m_req_tvalid;
  logic        m_req_tready;

  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [15:0] paddr;
  logic [31:0] pwdata;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
  logic        irq;

  // DUT
  hfh_top u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_a_tdata   (line_tdata[0]),
      .s_a_tkeep   (line_tkeep[0]),
      .s_a_tlast   (line_tlast[0]),
      .s_a_tuser   (line_tuser[0]),
      .s_a_tvalid  (line_tvalid[0]),
      .s_a_tready  (line_tready[0]),
      .s_b_tdata   (line_tdata[1]),
      .s_b_tkeep   (line_tkeep[1]),
      .s_b_tlast   (line_tlast[1]),
      .s_b_tuser   (line_tuser[1]),
      .s_b_tvalid  (line_tvalid[1]),
      .s_b_tready  (line_tready[1]),
      .s_r_tdata   (line_tdata[2]),
      .s_r_tkeep   (line_tkeep[2]),
      .s_r_tlast   (line_tlast[2]),
      .s_r_tuser   (line_tuser[2]),
      .s_r_tvalid  (line_tvalid[2]),
      .s_r_tready  (line_tready[2]),
      .s_rec_tdata (line_tdata[3]),
      .s_rec_tkeep (line_tkeep[3]),
      .s_rec_tlast (line_tlast[3]),
      .s_rec_tuser (line_tuser[3]),
      .s_rec_tvalid(line_tvalid[3]),
      .s_rec_tready(line_tready[3]),
      .m_msg_tdata (m_msg_tdata),
      .m_msg_tkeep (m_msg_tkeep),
      .m_msg_tlast (m_msg_tlast),
      .m_msg_tid   (m_msg_tid),
      .m_msg_tuser (m_msg_tuser),
      .m_msg_tvalid(m_msg_tvalid),
      .m_msg_tready(m_msg_tready),
      .m_req_tdata (m_req_tdata),
      .m_req_tkeep (m_req_tkeep),
      .m_req_tlast (m_req_tlast),
      .m_req_tvalid(m_req_tvalid),
      .m_req_tready(m_req_tready),
      .psel        (psel),
      .penable     (penable),
      .pwrite      (pwrite),
      .paddr       (paddr),
      .pwdata      (pwdata),
      .prdata      (prdata),
      .pready      (pready),
      .pslverr     (pslverr),
      .irq         (irq)
  );

  // RESET DRIVER
  logic        reset_request;
  int unsigned reset_length;

  hfh_tb_reset u_reset (
      .clk    (clk),
      .request(reset_request),
      .length (reset_length),
      .rst_n  (rst_n)
  );

  // APB
  logic go;
  logic apb_done;
  logic lines_done;
  int unsigned quiet_cycles;

  hfh_tb_apb u_apb (
      .clk          (clk),
      .rst_n        (rst_n),
      .cycle        (cycle),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .input_ready  (line_tready[0]),
      .clear_cycles (clear_cycles),
      .lines_done   (lines_done),
      .quiet_cycles (quiet_cycles),
      .reset_request(reset_request),
      .reset_length (reset_length),
      .go           (go),
      .done         (apb_done)
  );

  // LINES
  logic request_done;
  logic [31:0] request_addr;
  logic [15:0] request_port;
  logic [79:0] request_session;
  logic [63:0] request_first;
  logic [15:0] request_count;
  logic line_done[Lines];
  int unsigned line_frame[Lines];
  int unsigned line_beat[Lines];

  for (genvar line = 0; line < Lines; line++) begin : g_line
    localparam string Name = line == 0 ? "a" : line == 1 ? "b" : line == 2 ? "r" : "rec";

    hfh_tb_line #(
        .LINE  (line),
        .NAME  (Name),
        .SERVER(line == 3)
    ) u_line (
        .clk         (clk),
        .rst_n       (rst_n),
        .cycle       (cycle),
        .go          (go),
        .request_done(request_done),
        .request_addr(request_addr),
        .request_port(request_port),
        .request_session(request_session),
        .request_first(request_first),
        .request_count(request_count),
        .tdata      (line_tdata[line]),
        .tkeep      (line_tkeep[line]),
        .tlast      (line_tlast[line]),
        .tuser      (line_tuser[line]),
        .tvalid     (line_tvalid[line]),
        .tready     (line_tready[line]),
        .frame_index(line_frame[line]),
        .beat_index (line_beat[line]),
        .done       (line_done[line])
    );
  end

  assign lines_done = line_done[0] && line_done[1] && line_done[2] && line_done[3];

  // SINK AND REQUEST CAPTURE
  hfh_tb_sink u_sink (
      .clk   (clk),
      .rst_n (rst_n),
      .cycle (cycle),
      .tdata (m_msg_tdata),
      .tkeep (m_msg_tkeep),
      .tlast (m_msg_tlast),
      .tid   (m_msg_tid),
      .tuser (m_msg_tuser),
      .tvalid(m_msg_tvalid),
      .tready(m_msg_tready)
  );

  hfh_tb_req u_req (
      .clk       (clk),
      .rst_n     (rst_n),
      .cycle     (cycle),
      .tdata     (m_req_tdata),
      .tkeep     (m_req_tkeep),
      .tlast     (m_req_tlast),
      .tvalid    (m_req_tvalid),
      .tready    (m_req_tready),
      .frame_done(request_done),
      .request_addr(request_addr),
      .request_port(request_port),
      .request_session(request_session),
      .request_first(request_first),
      .request_count(request_count)
  );

  // INPUT BEAT LOG
  int in_fd;
  int event_fd;

  initial begin
    #1;
    in_fd = $fopen({dir, "/in_beats.txt"}, "w");
    event_fd = $fopen({dir, "/events.txt"}, "w");
    if (in_fd == 0 || event_fd == 0) fail("cannot open capture files");
  end

  always @(posedge clk) begin
    for (int line = 0; line < Lines; line++) begin
      if (line_tvalid[line] && line_tready[line]) begin
        $fdisplay(in_fd, "%0d %0d %0d %0d", cycle, line, line_frame[line], line_beat[line]);
      end
    end
  end

  // GAP UNIT REQUEST PROBE
  // The request target is counted from the cycle the gap unit decides to request, which
  // no port shows, so its decisions and its request output are logged for the checker.
`ifdef HFH_TB_GAP_PROBE
  int gap_fd;
  logic gap_waiting = 1'b0;

  initial begin
    #1;
    gap_fd = $fopen({dir, "/gap_req.txt"}, "w");
    if (gap_fd == 0) fail("cannot open gap_req.txt");
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      gap_waiting <= 1'b0;
    end else begin
`ifdef HFH_TB_GAP_DECIDE
      if (`HFH_TB_GAP_PATH.gap_req_decide_valid) begin
        $fdisplay(gap_fd, "%0d D %0d %0d %0d", cycle, `HFH_TB_GAP_PATH.gap_req_decide_channel,
                  `HFH_TB_GAP_PATH.gap_req_decide_slot, `HFH_TB_GAP_PATH.gap_req_decide_retry);
      end
`endif
      if (`HFH_TB_GAP_PATH.gap_req_valid && !gap_waiting) begin
        $fdisplay(gap_fd, "%0d %0d %h %0d %0d %0d", cycle, `HFH_TB_GAP_PATH.gap_req_channel,
                  `HFH_TB_GAP_PATH.gap_req_first, `HFH_TB_GAP_PATH.gap_req_count,
                  `HFH_TB_GAP_PATH.gap_req_retry, `HFH_TB_GAP_PATH.gap_req_slot);
      end
      if (`HFH_TB_GAP_PATH.gap_req_valid && `HFH_TB_GAP_PATH.gap_req_ready) begin
        $fdisplay(gap_fd, "%0d T", cycle);
      end
      gap_waiting <= `HFH_TB_GAP_PATH.gap_req_valid && !`HFH_TB_GAP_PATH.gap_req_ready;
    end
  end
`endif

  // PROTOCOL CHECKS
  hfh_tb_protocol #(
      .LINES(Lines)
  ) u_protocol (
      .clk         (clk),
      .rst_n       (rst_n),
      .cycle       (cycle),
      .go          (go),
      .ready_delay (ready_delay),
      .apb_ready_delay(apb_ready_delay),
      .clear_cycles(clear_cycles),
      .line_tvalid (line_tvalid),
      .line_tready (line_tready),
      .m_msg_tvalid(m_msg_tvalid),
      .m_req_tvalid(m_req_tvalid),
      .psel        (psel),
      .penable     (penable),
      .pwrite      (pwrite),
      .paddr       (paddr),
      .pready      (pready),
      .pslverr     (pslverr),
      .irq         (irq),
      .event_fd    (event_fd)
  );

  // WATCHDOG AND END OF RUN
  // Quiet cycles count only once every line has sent its last frame, so that work the
  // last frames start (a rebuild, a release) is waited for after them.
  always @(posedge clk) begin
    if (!m_msg_tvalid && !m_req_tvalid && lines_done) quiet_cycles <= quiet_cycles + 1;
    else quiet_cycles <= 0;
  end

  initial quiet_cycles = 0;

  function automatic string pending_work();
    string text;
    text = "";
    if (!go) text = {text, " no GO yet"};
    if (!apb_done) text = {text, $sformatf(" apb.txt line %0d open", u_apb.line_number)};
    for (int line = 0; line < Lines; line++) begin
      if (!line_done[line]) text = {text, $sformatf(" line %0d at frame %0d", line, line_frame[line])};
    end
    if (m_msg_tvalid) text = {text, " m_msg_tvalid high"};
    if (m_req_tvalid) text = {text, " m_req_tvalid high"};
    return text;
  endfunction

  task automatic finish_run();
    finishing = 1'b1;
    $fdisplay(event_fd, "%0d end", cycle);
    $fflush();
    if (fail_reason == "") begin
      write_status("PASS");
      $display("[%0d] TB PASS", cycle);
      $finish;
    end else begin
      $display("[%0d] TB FAIL (%0d checks failed), first: %s", cycle, fail_count, fail_reason);
      $fatal(1, "testbench checks failed");
    end
  endtask

  always @(posedge clk) begin
    if (!finishing && cycle >= max_cycles) begin
      fail($sformatf("watchdog: max_cycles %0d reached,%s", max_cycles, pending_work()));
      finish_run();
    end else if (!finishing && fail_reason != "" && stop_on_fail) begin
      finish_run();
    end else if (!finishing && apb_done && lines_done && quiet_cycles >= drain_cycles) begin
      finish_run();
    end
  end

endmodule
