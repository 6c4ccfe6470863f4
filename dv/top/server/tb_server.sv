`timescale 1ps / 1ps

// The bus-functional models report through tb_top, so this bench takes that name.
module tb_top;

  localparam int ClockPeriod = 2778;

  logic clk = 1'b0;
  always #(ClockPeriod / 2) clk = ~clk;

  longint unsigned cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  string dir;
  string fail_reason = "";
  logic rst_n = 1'b1;

  function automatic void fail(string reason);
    int fd;
    $display("[%0d] TB FAIL: %s", cycle, reason);
    if (fail_reason == "") begin
      fail_reason = reason;
      fd = $fopen({dir, "/tb_status.txt"}, "w");
      $fdisplay(fd, "FAIL %s", reason);
      $fclose(fd);
    end
  endfunction

  // REQUEST DRIVER
  // Plays req_in.txt (<cycle> <frame_hex>) on the request capture's input.
  logic [63:0] req_tdata = '0;
  logic [ 7:0] req_tkeep = '0;
  logic        req_tlast = 1'b0;
  logic        req_tvalid = 1'b0;
  logic        req_tready;
  logic        request_done;
  logic [31:0] request_addr;
  logic [15:0] request_port;
  logic [79:0] request_session;
  logic [63:0] request_first;
  logic [15:0] request_count;

  task automatic send(string hex);
    automatic int unsigned length = hex.len() / 2;
    automatic byte unsigned frame[] = new[length];
    for (int i = 0; i < length; i++) begin
      automatic string pair = hex.substr(2 * i, 2 * i + 1);
      frame[i] = byte'(pair.atohex());
    end
    for (int beat = 0; 8 * beat < length; beat++) begin
      automatic int unsigned count = length - 8 * beat > 8 ? 8 : length - 8 * beat;
      req_tvalid <= 1'b1;
      req_tlast  <= 8 * beat + count == length;
      req_tkeep  <= 8'((9'h1 << count) - 9'h1);
      for (int i = 0; i < 8; i++) req_tdata[8*i+:8] <= i < count ? frame[8*beat+i] : 8'h0;
      do @(posedge clk); while (!req_tready);
    end
    req_tvalid <= 1'b0;
    req_tlast  <= 1'b0;
  endtask

  logic line_done;
  int unsigned line_frame;
  int unsigned line_beat;
  logic [63:0] rec_tdata;
  logic [ 7:0] rec_tkeep;
  logic        rec_tlast;
  logic        rec_tuser;
  logic        rec_tvalid;
  logic        go = 1'b0;

  hfh_tb_req u_req (
      .clk            (clk),
      .rst_n          (rst_n),
      .cycle          (cycle),
      .tdata          (req_tdata),
      .tkeep          (req_tkeep),
      .tlast          (req_tlast),
      .tvalid         (req_tvalid),
      .tready         (req_tready),
      .frame_done     (request_done),
      .request_addr   (request_addr),
      .request_port   (request_port),
      .request_session(request_session),
      .request_first  (request_first),
      .request_count  (request_count)
  );

  hfh_tb_line #(
      .LINE  (3),
      .NAME  ("rec"),
      .SERVER(1'b1)
  ) u_server (
      .clk            (clk),
      .rst_n          (rst_n),
      .cycle          (cycle),
      .go             (go),
      .request_done   (request_done),
      .request_addr   (request_addr),
      .request_port   (request_port),
      .request_session(request_session),
      .request_first  (request_first),
      .request_count  (request_count),
      .tdata          (rec_tdata),
      .tkeep          (rec_tkeep),
      .tlast          (rec_tlast),
      .tuser          (rec_tuser),
      .tvalid         (rec_tvalid),
      .tready         (1'b1),
      .frame_index    (line_frame),
      .beat_index     (line_beat),
      .done           (line_done)
  );

  // CAPTURE
  int out_fd;
  always @(posedge clk) begin
    if (rec_tvalid) begin
      $fdisplay(out_fd, "%0d %0d %0d %0d %0d", cycle, line_frame, line_beat, rec_tlast,
                rec_tlast && rec_tuser);
    end
  end

  initial begin
    int fd;
    string text;
    string hex;
    longint unsigned due;
    if (!$value$plusargs("dir=%s", dir)) $fatal(1, "no run directory");
    out_fd = $fopen({dir, "/rec_beats.txt"}, "w");
    fd = $fopen({dir, "/req_in.txt"}, "r");
    if (fd == 0) fail("req_in.txt is missing");
    @(posedge clk);
    go <= 1'b1;
    while (fd != 0 && !$feof(fd)) begin
      text = "";
      if ($fgets(text, fd) == 0) break;
      if ($sscanf(text, "%d %s", due, hex) != 2) continue;
      while (cycle < due) @(posedge clk);
      send(hex);
    end
    repeat (3000) @(posedge clk);
    if (fail_reason == "") begin
      fd = $fopen({dir, "/tb_status.txt"}, "w");
      $fdisplay(fd, "PASS");
      $fclose(fd);
    end
    $fclose(out_fd);
    $finish;
  end

endmodule
