`timescale 1ps / 1ps

module hfh_tb_req #(
    parameter int CLOCK_PERIOD = 2778  // ps
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  longint unsigned       cycle,
    input  logic           [63:0] tdata,
    input  logic           [ 7:0] tkeep,
    input  logic                  tlast,
    input  logic                  tvalid,
    output logic                  tready,
    output logic                  frame_done,  // a frame ended in the previous cycle
    // Fields of the frame that ended, valid with frame_done
    output logic           [31:0] request_addr,
    output logic           [15:0] request_port,
    output logic           [79:0] request_session,
    output logic           [63:0] request_first,
    output logic           [15:0] request_count
);

  localparam int MaxFrame = 2048;

  int unsigned ready_pct = 100;
  int log_fd;
  int pcap_fd;

  byte unsigned frame[MaxFrame];
  int unsigned frame_length = 0;
  longint unsigned frame_cycle = 0;
  longint unsigned frames = 0;

  bit          was_waiting = 1'b0;
  logic [63:0] held_data;
  logic [ 7:0] held_keep;
  logic        held_last;

  // PCAP OUTPUT
  // Nanosecond pcap (magic a1b23c4d), Ethernet link type, little-endian fields.
  task automatic put32(int unsigned value);
    $fwrite(pcap_fd, "%c%c%c%c", value[7:0], value[15:8], value[23:16], value[31:24]);
  endtask

  task automatic put16(int unsigned value);
    $fwrite(pcap_fd, "%c%c", value[7:0], value[15:8]);
  endtask

  task automatic write_frame();
    longint unsigned time_ns;
    time_ns = frame_cycle * CLOCK_PERIOD / 1000;
    put32(32'(time_ns / 1000000000));
    put32(32'(time_ns % 1000000000));
    put32(frame_length);
    put32(frame_length);
    for (int i = 0; i < frame_length; i++) $fwrite(pcap_fd, "%c", frame[i]);
  endtask

  initial begin
    void'($value$plusargs("req_ready_pct=%d", ready_pct));
    if (ready_pct > 100) ready_pct = 100;
    tready = 1'b0;
    frame_done = 1'b0;
    #1;
    log_fd  = $fopen({tb_top.dir, "/req_beats.txt"}, "w");
    pcap_fd = $fopen({tb_top.dir, "/req.pcap"}, "wb");
    if (log_fd == 0 || pcap_fd == 0) begin
      tb_top.fail("cannot open req_beats.txt or req.pcap");
    end else begin
      put32(32'ha1b23c4d);
      put16(2);
      put16(4);
      put32(0);
      put32(0);
      put32(65535);
      put32(1);
    end
  end

  always @(posedge clk) begin
    tready <= $urandom_range(99) < ready_pct;
    frame_done <= rst_n && tvalid && tready && tlast;
  end

  // REQUEST FIELDS
  // Taken at the IPv4 header length of the frame, so that options would not shift them.
  task automatic decode_request();
    automatic int unsigned l4 = 14 + 4 * (frame[14] & 8'h0f);
    automatic int unsigned payload = l4 + 8;
    request_addr <= {frame[30], frame[31], frame[32], frame[33]};
    request_port <= {frame[l4+2], frame[l4+3]};
    for (int i = 0; i < 10; i++) request_session[79-8*i-:8] <= frame[payload+i];
    for (int i = 0; i < 8; i++) request_first[63-8*i-:8] <= frame[payload+10+i];
    request_count <= {frame[payload+18], frame[payload+19]};
  endtask

  // CAPTURE
  always @(posedge clk) begin
    if (!rst_n) begin
      frame_length = 0;
    end else if (tvalid && tready) begin
      automatic int unsigned count = $countones(tkeep);
      $fdisplay(log_fd, "%0d %02h %0d %h", cycle, tkeep, tlast, tdata);
      if (tkeep == 0 || (tkeep & (tkeep + 8'h1)) != 0 || (!tlast && tkeep != 8'hff)) begin
        tb_top.fail($sformatf("m_req_tkeep %02h breaks the byte rules", tkeep));
      end
      if (frame_length == 0) frame_cycle = cycle;
      for (int i = 0; i < count; i++) begin
        if (frame_length < MaxFrame) frame[frame_length] = tdata[8*i+:8];
        frame_length++;
      end
      if (tlast) begin
        if (frame_length > MaxFrame) begin
          tb_top.fail($sformatf("request frame of %0d bytes", frame_length));
        end else begin
          write_frame();
          if (frame_length >= 14 + 20 + 8 + 20) decode_request();
        end
        frames++;
        frame_length = 0;
      end
    end
  end

  // OUTPUT HANDSHAKE RULES
  always @(posedge clk) begin
    if (!rst_n) begin
      if (tvalid && cycle != 0) tb_top.fail("m_req_tvalid high while rst_n is low");
      was_waiting <= 1'b0;
    end else begin
      if ($isunknown(tvalid)) tb_top.fail("m_req_tvalid is unknown");
      if (was_waiting) begin
        if (!tvalid) begin
          tb_top.fail("m_req_tvalid dropped before tready");
        end else if (tdata !== held_data || tkeep !== held_keep || tlast !== held_last) begin
          tb_top.fail("m_req payload changed while waiting for tready");
        end
      end
      was_waiting <= tvalid && !tready;
      held_data <= tdata;
      held_keep <= tkeep;
      held_last <= tlast;
    end
  end

  final begin
    if (log_fd != 0) $fclose(log_fd);
    if (pcap_fd != 0) $fclose(pcap_fd);
  end

endmodule
