module tb_crc;

  logic [31:0] crc32_in;
  logic [63:0] crc32_data;
  logic [7:0] crc32_keep;
  logic [31:0] crc32_out;
  logic [15:0] crc16_in;
  logic [7:0] crc16_data;
  logic [15:0] crc16_out;

  int errors = 0;
  int beats = 0;
  int frames = 0;
  int bytes_seen[9];

  hfh_crc32_64 u_crc32 (
      .crc_in (crc32_in),
      .data   (crc32_data),
      .keep   (crc32_keep),
      .crc_out(crc32_out)
  );

  hfh_crc16_ccitt_8 u_crc16 (
      .crc_in (crc16_in),
      .data   (crc16_data),
      .crc_out(crc16_out)
  );

  function automatic int keep_count(logic [7:0] keep);
    int count = 0;
    for (int i = 0; i < 8; i++) count += int'(keep[i]);
    return count;
  endfunction

  initial begin
    string dir;
    int file;
    int fields;
    int unsigned first;
    logic [7:0] keep;
    logic [63:0] data;
    logic [31:0] running;
    logic [31:0] final_value;
    logic [31:0] state;
    logic [15:0] state_in;
    logic [7:0] byte_in;
    logic [15:0] state_out;
    int crc16_checks = 0;

    if (!$value$plusargs("vectors=%s", dir)) dir = ".";

    // CRC-32 FRAMES
    file = $fopen({dir, "/crc32.txt"}, "r");
    if (file == 0) $fatal(1, "cannot open crc32.txt");
    state = 32'hFFFF_FFFF;
    while (!$feof(
        file
    )) begin
      fields = $fscanf(file, "%h %h %h %h %h\n", first, keep, data, running, final_value);
      if (fields != 5) break;
      if (first != 0) begin
        state = 32'hFFFF_FFFF;
        frames++;
      end
      crc32_in   = state;
      crc32_data = data;
      crc32_keep = keep;
      #1;
      beats++;
      bytes_seen[keep_count(keep)]++;
      if (crc32_out !== running || ~crc32_out !== final_value) begin
        errors++;
        if (errors < 20)
          $display(
              "ERROR crc32 beat %0d keep %02x: %08x, expected %08x", beats, keep, crc32_out, running
          );
      end
      state = running;
    end
    $fclose(file);

    // CRC-16 BYTES
    file = $fopen({dir, "/crc16.txt"}, "r");
    if (file == 0) $fatal(1, "cannot open crc16.txt");
    while (!$feof(
        file
    )) begin
      fields = $fscanf(file, "%h %h %h\n", state_in, byte_in, state_out);
      if (fields != 3) break;
      crc16_in   = state_in;
      crc16_data = byte_in;
      #1;
      crc16_checks++;
      if (crc16_out !== state_out) begin
        errors++;
        if (errors < 40)
          $display(
              "ERROR crc16 %04x byte %02x: %04x, expected %04x",
              state_in,
              byte_in,
              crc16_out,
              state_out
          );
      end
    end
    $fclose(file);

    for (int i = 0; i <= 8; i++) begin
      if (bytes_seen[i] == 0) begin
        errors++;
        $display("ERROR no beat with %0d bytes", i);
      end
    end
    if (beats < 100000 || crc16_checks < 200000) begin
      errors++;
      $display("ERROR only %0d crc32 beats and %0d crc16 checks read", beats, crc16_checks);
    end

    if (errors == 0)
      $display(
          "TEST PASS %0d frames, %0d crc32 beats, %0d crc16 bytes", frames, beats, crc16_checks
      );
    else $display("TEST FAIL %0d errors", errors);
    $finish;
  end

endmodule
