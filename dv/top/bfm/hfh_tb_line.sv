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
    if (SERVER) read_replies();
  end

  // PACING AND HANDSHAKE
  always @(posedge clk) begin
    automatic longint unsigned next_units = (cycle + 1) * CycleUnits;

    if (go && !go_seen) begin
      go_seen  = 1'b1;
      go_cycle = cycle + 1;
    end
    if (request_done) request_end.push_back(cycle - 1);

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
      pull = reset_pull && !tready && !tvalid;

      if (file_start != Never && file_start <= reply_start &&
          (file_start <= next_units || pull)) begin
        if (!take_frame(file_hex, file_bad)) begin
          tb_top.fail($sformatf("%s line %0d: bad hex digit", file_name, file_line));
        end
        frame_index <= file_taken;
        file_taken++;
        file_ready = read_file_frame();
        started    = 1'b1;
        beat_due   = pull && file_start > next_units ? next_units : file_start;
      end else if (reply_start != Never && (reply_start <= next_units || pull)) begin
        if (!take_frame(reply_hex[reply_next], reply_bad[reply_next])) begin
          tb_top.fail($sformatf("replies.txt frame %0d: bad hex digit", reply_next));
        end
        frame_index <= file_total + reply_next;
        reply_next++;
        started  = 1'b1;
        beat_due = pull && reply_start > next_units ? next_units : reply_start;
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

    done <= !started && !file_ready && reply_next >= reply_request.size();
  endtask

  final begin
    if (file != 0) $fclose(file);
  end

endmodule
