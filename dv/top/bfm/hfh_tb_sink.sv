`timescale 1ps / 1ps

module hfh_tb_sink (
    input  logic                   clk,
    input  logic                   rst_n,
    input  longint unsigned        cycle,
    input  logic            [ 63:0] tdata,
    input  logic            [  7:0] tkeep,
    input  logic                   tlast,
    input  logic            [  2:0] tid,
    input  logic            [137:0] tuser,
    input  logic                   tvalid,
    output logic                   tready
);

  localparam int Lanes = 6;
  localparam int CancelBit = 136;
  localparam int GapBit = 135;
  localparam int SessionBit = 137;

  int unsigned ready_pct = 100;
  int unsigned stall_period = 0;
  int unsigned stall_length = 0;
  longint unsigned window_start[$];     // stalls.txt, first cycle of each window
  longint unsigned window_end[$];       // and the first cycle after it
  int log_fd;

  // LANE STATE
  bit           in_message[Lanes];
  logic [137:0] message_user[Lanes];
  int unsigned  message_beats[Lanes];
  longint unsigned messages = 0;
  longint unsigned beats = 0;

  // HELD BEAT
  bit           was_waiting = 1'b0;
  logic [ 63:0] held_data;
  logic [  7:0] held_keep;
  logic         held_last;
  logic [  2:0] held_id;
  logic [137:0] held_user;

  initial begin
    void'($value$plusargs("ready_pct=%d", ready_pct));
    void'($value$plusargs("stall_period=%d", stall_period));
    void'($value$plusargs("stall_len=%d", stall_length));
    if (ready_pct > 100) ready_pct = 100;
    tready = 1'b0;
    for (int lane = 0; lane < Lanes; lane++) in_message[lane] = 1'b0;
    #1;
    log_fd = $fopen({tb_top.dir, "/out_beats.txt"}, "w");
    if (log_fd == 0) tb_top.fail("cannot open out_beats.txt");
    read_stalls();
  end

  // STALL WINDOWS
  // stalls.txt is optional. Each line "<first_cycle> <cycles>" holds m_msg_tready low for
  // that many cycles, on top of ready_pct and stall_period.
  task automatic read_stalls();
    int fd;
    int count;
    longint unsigned first;
    longint unsigned length;
    string line;
    fd = $fopen({tb_top.dir, "/stalls.txt"}, "r");
    if (fd == 0) return;
    while ($fgets(line, fd) != 0) begin
      if (line.len() == 0 || line[0] == "#" || line[0] == "\n") continue;
      count = $sscanf(line, "%d %d", first, length);
      if (count != 2) begin
        tb_top.fail($sformatf("stalls.txt line not parsed: %s", line));
        continue;
      end
      window_start.push_back(first);
      window_end.push_back(first + length);
    end
    $fclose(fd);
  endtask

  function automatic bit in_window(longint unsigned at);
    foreach (window_start[i]) begin
      if (at >= window_start[i] && at < window_end[i]) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit keep_contiguous(logic [7:0] keep);
    return keep != 0 && ((keep & (keep + 8'h1)) == 0);
  endfunction

  // BACKPRESSURE
  always @(posedge clk) begin
    automatic bit ready = $urandom_range(99) < ready_pct;
    if (stall_period != 0 && ((cycle + 1) % stall_period) < stall_length) ready = 1'b0;
    if (in_window(cycle + 1)) ready = 1'b0;
    tready <= ready;
  end

  // CAPTURE AND MESSAGE CHECKS
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int lane = 0; lane < Lanes; lane++) in_message[lane] = 1'b0;
    end else if (tvalid && tready) begin
      $fdisplay(log_fd, "%0d %0d %02h %0d %h %h", cycle, tid, tkeep, tlast, tuser, tdata);
      beats++;

      if (tid >= Lanes) begin
        tb_top.fail($sformatf("m_msg_tid %0d is not a lane", tid));
      end else begin
        if (!keep_contiguous(tkeep)) begin
          tb_top.fail($sformatf("m_msg_tkeep %02h not contiguous from byte 0 (lane %0d)", tkeep, tid));
        end
        if (!tlast && tkeep != 8'hff) begin
          tb_top.fail($sformatf("m_msg_tkeep %02h on a beat before TLAST (lane %0d)", tkeep, tid));
        end
        if (in_message[tid] && tuser != message_user[tid]) begin
          tb_top.fail($sformatf("m_msg_tuser changed inside a message on lane %0d", tid));
        end
        if (tuser[CancelBit]) begin
          if (in_message[tid] || !tlast || tkeep != 8'hff) begin
            tb_top.fail($sformatf("cancel record on lane %0d is not one full beat", tid));
          end
          if (tuser[GapBit] || tuser[SessionBit]) begin
            tb_top.fail($sformatf("cancel record on lane %0d carries the gap or session flag", tid));
          end
        end
        if (!in_message[tid]) begin
          message_user[tid]  = tuser;
          message_beats[tid] = 0;
        end
        message_beats[tid]++;
        in_message[tid] = !tlast;
        if (tlast) messages++;
      end
    end
  end

  // OUTPUT HANDSHAKE RULES
  always @(posedge clk) begin
    if (!rst_n) begin
      if (tvalid && cycle != 0) tb_top.fail("m_msg_tvalid high while rst_n is low");
      was_waiting <= 1'b0;
    end else begin
      if ($isunknown(tvalid)) tb_top.fail("m_msg_tvalid is unknown");
      if (was_waiting) begin
        if (!tvalid) begin
          tb_top.fail("m_msg_tvalid dropped before tready");
        end else if (tdata !== held_data || tkeep !== held_keep || tlast !== held_last ||
                     tid !== held_id || tuser !== held_user) begin
          tb_top.fail("m_msg payload changed while waiting for tready");
        end
      end
      was_waiting <= tvalid && !tready;
      held_data <= tdata;
      held_keep <= tkeep;
      held_last <= tlast;
      held_id   <= tid;
      held_user <= tuser;
    end
  end

  final begin
    if (log_fd != 0) $fclose(log_fd);
  end

endmodule
