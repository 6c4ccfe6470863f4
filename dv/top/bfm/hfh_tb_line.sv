`timescale 1ps / 1ps

module hfh_tb_line #(
    parameter int    LINE = 0,
    parameter string NAME = "a",
    parameter bit    SERVER = 1'b0  // answers captured requests from replies.txt
) (
    input  logic               clk,
    input  logic               rst_n,
    input  longint unsigned    cycle,
    input  logic               go,
    input  logic               request_done,  // a request frame ended in the previous cycle
    input  logic        [31:0] request_addr,
    input  logic        [15:0] request_port,
    input  logic        [79:0] request_session,
    input  logic        [63:0] request_first,
    input  logic        [15:0] request_count,
    output logic        [63:0] tdata,
    output logic        [ 7:0] tkeep,
    output logic               tlast,
    output logic               tuser,
    output logic               tvalid,
    input  logic               tready,
    output int unsigned        frame_index,
    output int unsigned        beat_index,
    output logic               done
);

  // Wire time is counted in units of 1/36 byte time, so a cycle is 125 units and a beat
  // 288 units (156.25 M beats/s against 360 MHz).
  localparam longint unsigned CycleUnits = 125;
  localparam longint unsigned ByteUnits = 36;
  localparam longint unsigned BeatUnits = 8 * ByteUnits;
  localparam longint unsigned GapUnits = 20 * ByteUnits;
  localparam longint unsigned Never = 64'hffff_ffff_ffff_ffff;

  string       file_name;
  int          file;
  int          file_line = 0;
  bit          reset_pull = 1'b1;
  bit          junk = 1'b1;

  // FILE FRAMES
  bit          file_ready = 1'b0;
  longint unsigned file_due;
  bit          file_bad;
  string       file_hex;
  int unsigned file_total = 0;
  int unsigned file_taken = 0;

  // REPLIES
  int unsigned reply_request[$];
  longint unsigned reply_delay[$];
  bit          reply_bad[$];
  string       reply_hex[$];
  int unsigned reply_next = 0;
  longint unsigned request_end[$];

  // RECOVERY SERVER
  // Stock of venue packets the server can send, matched to a request by the server
  // address, the session and an overlap of sequence ranges.
  logic [31:0] stock_addr[$];
  logic [15:0] stock_port[$];
  logic [79:0] stock_session[$];
  logic [63:0] stock_seq[$];
  logic [15:0] stock_count[$];
  logic [63:0] stock_mask[$];
  string       stock_hex[$];
  longint unsigned server_delay = 300;
  int unsigned server_requests = 0;
  int unsigned lose_request[$];
  int unsigned twice_request[$];
  int unsigned drop_request[$];
  int unsigned drop_packet[$];
  int unsigned bad_request[$];
  int unsigned bad_packet[$];
  longint unsigned answer_due[$];
  int unsigned answer_stock[$];
  bit          answer_bad[$];
  int unsigned answer_taken = 0;
  int          server_fd = 0;

  // CURRENT FRAME
  bit          started = 1'b0;
  byte unsigned frame[];
  int unsigned frame_length = 0;
  bit          fcs_bad;
  int unsigned next_beat = 0;

  // PACING
  longint unsigned wire_free = 0;
  longint unsigned beat_due = 0;
  longint unsigned offered_cycle = 0;
  bit          go_seen = 1'b0;
  longint unsigned go_cycle = 0;

  function automatic int hex_digit(byte character);
    if (character >= "0" && character <= "9") return int'(character) - "0";
    if (character >= "a" && character <= "f") return int'(character) - "a" + 10;
    if (character >= "A" && character <= "F") return int'(character) - "A" + 10;
    return -1;
  endfunction

  function automatic bit skipped(string text);
    return text.len() == 0 || text.substr(0, 0) == "#" || text.substr(0, 0) == "\n";
  endfunction

  // FILE READING
  function automatic bit read_file_frame();
    string text;
    string hex;
    longint unsigned due;
    int bad;
    int fields;

    while (file != 0 && !$feof(file)) begin
      text = "";
      if ($fgets(text, file) == 0) break;
      file_line++;
      hex = "";
      fields = $sscanf(text, "%d %d %s", due, bad, hex);
      if (fields <= 0 || skipped(text)) continue;
      if (fields != 3 || hex.len() == 0 || hex.len() % 2 != 0 || bad < 0 || bad > 1) begin
        tb_top.fail($sformatf("%s line %0d unparsed", file_name, file_line));
        return 1'b0;
      end
      file_due = due;
      file_bad = bad[0];
      file_hex = hex;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int unsigned count_frames(string name);
    int handle;
    string text;
    int unsigned count;
    count  = 0;
    handle = $fopen(name, "r");
    if (handle == 0) return 0;
    while (!$feof(handle)) begin
      text = "";
      if ($fgets(text, handle) == 0) break;
      if (!skipped(text) && text.len() > 2) count++;
    end
    $fclose(handle);
    return count;
  endfunction

  function automatic void read_replies();
    int handle;
    string text;
    string hex;
    int unsigned request;
    longint unsigned delay;
    int bad;
    int number;
    number = 0;
    handle = $fopen({tb_top.dir, "/replies.txt"}, "r");
    if (handle == 0) return;
    while (!$feof(handle)) begin
      text = "";
      if ($fgets(text, handle) == 0) break;
      number++;
      hex = "";
      if (!skipped(text) && (text.substr(0, 0) == "S" || text.substr(0, 0) == "O")) begin
        if (!read_server_line(text)) begin
          tb_top.fail($sformatf("replies.txt line %0d unparsed", number));
          break;
        end
        continue;
      end
      if (skipped(text) || $sscanf(text, "%d", request) <= 0) continue;
      if ($sscanf(text, "%d %d %d %s", request, delay, bad, hex) != 4 || hex.len() % 2 != 0 ||
          hex.len() == 0 || bad < 0 || bad > 1) begin
        tb_top.fail($sformatf("replies.txt line %0d unparsed", number));
        break;
      end
      reply_request.push_back(request);
      reply_delay.push_back(delay);
      reply_bad.push_back(bad[0]);
      reply_hex.push_back(hex);
    end
    $fclose(handle);
  endfunction

  function automatic bit read_server_line(string text);
    string tag;
    string kind;
    string hex;
    logic [31:0] addr;
    logic [15:0] port;
    logic [79:0] session;
    logic [63:0] seq;
    logic [15:0] count;
    logic [63:0] mask;
    int unsigned first;
    int unsigned second;
    if (text.substr(0, 0) == "S") begin
      if ($sscanf(text, "%s %h %h %h %h %h %h %s", tag, addr, port, session, seq, count, mask,
                  hex) != 8 || hex.len() == 0 || hex.len() % 2 != 0) begin
        return 1'b0;
      end
      stock_addr.push_back(addr);
      stock_port.push_back(port);
      stock_session.push_back(session);
      stock_seq.push_back(seq);
      stock_count.push_back(count);
      stock_mask.push_back(mask);
      stock_hex.push_back(hex);
      return 1'b1;
    end
    kind = "";
    first = 0;
    second = 0;
    // Every fault line carries both numbers, because $sscanf in this simulator returns
    // -1 when the text ends before the last conversion.
    if ($sscanf(text, "%s %s %d %d", tag, kind, first, second) != 4) return 1'b0;
    case (kind)
      "DELAY": server_delay = first;
      "LOSE": lose_request.push_back(first);
      "TWICE": twice_request.push_back(first);
      "DROP": begin
        drop_request.push_back(first);
        drop_packet.push_back(second);
      end
      "BAD": begin
        bad_request.push_back(first);
        bad_packet.push_back(second);
      end
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  function automatic bit listed(int unsigned list[$], int unsigned value);
    foreach (list[i]) if (list[i] == value) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit listed_pair(int unsigned requests[$], int unsigned packets[$],
                                     int unsigned request, int unsigned packet);
    foreach (requests[i]) if (requests[i] == request && packets[i] == packet) return 1'b1;
    return 1'b0;
  endfunction

  // Queues the stock packets that overlap the request that just ended.
  function automatic void answer();
    automatic int unsigned request = server_requests;
    automatic int unsigned copies = listed(twice_request, request) ? 2 : 1;
    automatic int unsigned packet;
    server_requests++;
    if (listed(lose_request, request)) return;
    for (int copy = 0; copy < copies; copy++) begin
      packet = 0;
      foreach (stock_hex[i]) begin
        automatic logic [63:0] first = request_first & stock_mask[i];
        automatic logic [63:0] ahead = (stock_seq[i] - first) & stock_mask[i];
        automatic logic [63:0] behind = (first - stock_seq[i]) & stock_mask[i];
        if (stock_addr[i] != request_addr || stock_port[i] != request_port ||
            stock_session[i] != request_session) begin
          continue;
        end
        if (!(ahead < 64'(request_count) || behind < 64'(stock_count[i]))) continue;
        if (!listed_pair(drop_request, drop_packet, request, packet)) begin
          answer_due.push_back(cycle - 1 + server_delay);
          answer_stock.push_back(i);
          answer_bad.push_back(listed_pair(bad_request, bad_packet, request, packet));
        end
        packet++;
      end
    end
  endfunction

  // Converts a frame's hex string into frame[]. Returns 0 on a bad digit.
  function automatic bit take_frame(string hex, bit bad);
    int high;
    int low;
    frame_length = hex.len() / 2;
    frame = new[frame_length];
    for (int i = 0; i < frame_length; i++) begin
      high = hex_digit(hex.getc(2 * i));
      low  = hex_digit(hex.getc(2 * i + 1));
      if (high < 0 || low < 0) return 1'b0;
      frame[i] = byte'(high * 16 + low);
    end
    fcs_bad = bad;
    return 1'b1;
  endfunction

  function automatic int unsigned beat_bytes(int unsigned beat);
    int unsigned left;
    left = frame_length - 8 * beat;
    return left > 8 ? 8 : left;
  endfunction

  function automatic longint unsigned later(longint unsigned first, longint unsigned second);
    return first > second ? first : second;
  endfunction

  // BEAT OUTPUT
  task automatic present(int unsigned beat);
    logic [63:0] data;
    int unsigned count;
    bit last;
    count = beat_bytes(beat);
    last  = 8 * beat + count == frame_length;
    data  = junk ? {$urandom, $urandom} : 64'h0;
    for (int i = 0; i < count; i++) data[8*i+:8] = frame[8*beat+i];
    tvalid     <= 1'b1;
    tdata      <= data;
    tkeep      <= 8'((9'h1 << count) - 9'h1);
    tlast      <= last;
    tuser      <= last ? fcs_bad : (junk ? 1'($urandom) : 1'b0);
    beat_index <= beat;
  endtask

  task automatic idle();
    tvalid <= 1'b0;
    tdata  <= junk ? {$urandom, $urandom} : 64'h0;
    tkeep  <= junk ? 8'($urandom) : 8'h0;
    tlast  <= junk ? 1'($urandom) : 1'b0;
    tuser  <= junk ? 1'($urandom) : 1'b0;
  endtask

  initial begin
    void'($value$plusargs("reset_pull=%d", reset_pull));
    void'($value$plusargs("line_junk=%d", junk));
    tvalid = 1'b0;
    tdata = '0;
    tkeep = '0;
    tlast = 1'b0;
    tuser = 1'b0;
    frame_index = 0;
    beat_index = 0;
    done = 1'b0;
    #1;
    file_name = {"line_", NAME, ".txt"};
    file = $fopen({tb_top.dir, "/", file_name}, "r");
    if (file == 0) tb_top.fail($sformatf("%s is missing", file_name));
    file_total = count_frames({tb_top.dir, "/", file_name});
    file_ready = read_file_frame();
    if (SERVER) begin
      read_replies();
      server_fd = $fopen({tb_top.dir, "/server_log.txt"}, "w");
      if (server_fd == 0) tb_top.fail("cannot open server_log.txt");
    end
  end

  // PACING AND HANDSHAKE
  always @(posedge clk) begin
    automatic longint unsigned next_units = (cycle + 1) * CycleUnits;

    if (go && !go_seen) begin
      go_seen  = 1'b1;
      go_cycle = cycle + 1;
    end
    if (request_done) request_end.push_back(cycle - 1);
    if (SERVER && request_done && stock_hex.size() != 0) answer();

    // HARDWARE RESET
    // The MAC is reset with the block: it drops the rest of a frame that has lost beats
    // to the reset and stays idle until rst_n rises. A frame not yet begun is kept.
    if (!rst_n) begin
      if (started && next_beat != 0) begin
        started   = 1'b0;
        next_beat = 0;
        wire_free = cycle * CycleUnits;
      end else if (started) begin
        beat_due = cycle * CycleUnits;
      end
      idle();
      done <= 1'b0;
    end else begin
      advance(next_units);
    end
  end

  task automatic advance(longint unsigned next_units);
    automatic longint unsigned file_start = Never;
    automatic longint unsigned reply_start = Never;
    automatic longint unsigned answer_start = Never;
    automatic longint unsigned free;
    automatic bit pull;

    // Accepted beat. A beat that waited for tready restarts the wire at its handshake.
    if (tvalid && tready) begin
      automatic longint unsigned start = cycle == offered_cycle ? beat_due : cycle * CycleUnits;
      if (8 * next_beat + beat_bytes(next_beat) >= frame_length) begin
        wire_free = start + beat_bytes(next_beat) * ByteUnits + GapUnits;
        started   = 1'b0;
        next_beat = 0;
      end else begin
        next_beat = next_beat + 1;
        beat_due  = start + BeatUnits;
      end
    end

    // Next frame: the file's next frame or a reply whose request has been captured,
    // whichever is due first. While tready is low (only in a reset) the line offers it at
    // once, so that the first cycle after the reset carries a beat.
    if (!started && go_seen) begin
      free = later(wire_free, go_cycle * CycleUnits);
      if (file_ready) file_start = later(free, file_due * CycleUnits);
      if (reply_next < reply_request.size() && request_end.size() > reply_request[reply_next]) begin
        reply_start = later(free, (request_end[reply_request[reply_next]] +
                                   reply_delay[reply_next]) * CycleUnits);
      end
      if (answer_due.size() != 0) answer_start = later(free, answer_due[0] * CycleUnits);
      pull = reset_pull && !tready && !tvalid;

      if (file_start != Never && file_start <= reply_start && file_start <= answer_start &&
          (file_start <= next_units || pull)) begin
        if (!take_frame(file_hex, file_bad)) begin
          tb_top.fail($sformatf("%s line %0d: bad hex digit", file_name, file_line));
        end
        frame_index <= file_taken;
        file_taken++;
        file_ready = read_file_frame();
        started    = 1'b1;
        beat_due   = pull && file_start > next_units ? next_units : file_start;
      end else if (reply_start != Never && reply_start <= answer_start &&
                   (reply_start <= next_units || pull)) begin
        if (!take_frame(reply_hex[reply_next], reply_bad[reply_next])) begin
          tb_top.fail($sformatf("replies.txt frame %0d: bad hex digit", reply_next));
        end
        frame_index <= file_total + reply_next;
        reply_next++;
        started  = 1'b1;
        beat_due = pull && reply_start > next_units ? next_units : reply_start;
      end else if (answer_start != Never && (answer_start <= next_units || pull)) begin
        if (!take_frame(stock_hex[answer_stock[0]], answer_bad[0])) begin
          tb_top.fail($sformatf("replies.txt stock %0d: bad hex digit", answer_stock[0]));
        end
        frame_index <= file_total + reply_request.size() + answer_taken;
        $fdisplay(server_fd, "%0d %0d %0d %0d", file_total + reply_request.size() + answer_taken,
                  answer_stock[0], answer_bad[0], cycle + 1);
        answer_taken++;
        void'(answer_due.pop_front());
        void'(answer_stock.pop_front());
        void'(answer_bad.pop_front());
        started  = 1'b1;
        beat_due = pull && answer_start > next_units ? next_units : answer_start;
      end
    end

    if (tvalid && !tready) begin
      // hold the beat
    end else if (started && beat_due <= next_units) begin
      present(next_beat);
      offered_cycle = cycle + 1;
    end else begin
      idle();
    end

    done <= !started && !file_ready && reply_next >= reply_request.size() &&
            answer_due.size() == 0;
  endtask

  final begin
    if (file != 0) $fclose(file);
    if (server_fd != 0) $fclose(server_fd);
  end

endmodule
