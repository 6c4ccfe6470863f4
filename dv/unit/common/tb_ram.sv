module tb_ram_sp_lane #(
    parameter int WIDTH      = 32,
    parameter int DEPTH      = 256,
    parameter int MACRO_KIND = 0
) (
    input logic clk,
    input logic active
);

  localparam int ADDR_W = $clog2(DEPTH);

  logic              en = 1'b0;
  logic              we = 1'b0;
  logic [ADDR_W-1:0] addr = '0;
  logic [ WIDTH-1:0] wdata = '0;
  logic [ WIDTH-1:0] rdata;

  logic [ WIDTH-1:0] model             [DEPTH];
  bit                written           [DEPTH];
  bit                pending = 1'b0;
  logic [ WIDTH-1:0] expected;
  int                window_base = 0;
  int                errors = 0;
  int                reads_checked = 0;
  int                writes = 0;

  hfh_ram_sp #(
      .WIDTH     (WIDTH),
      .DEPTH     (DEPTH),
      .MACRO_KIND(MACRO_KIND)
  ) u_dut (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int i = 0; i < WIDTH; i += 32) word = (word << 32) | WIDTH'($urandom);
    return word;
  endfunction

  // Addresses stay mostly in a small moving window, so reads often follow their writes.
  function automatic int random_address();
    if ($urandom_range(99) < 10) return $urandom_range(DEPTH - 1);
    return (window_base + $urandom_range(7)) % DEPTH;
  endfunction

  always @(negedge clk) begin
    int choice;
    if (pending) begin
      reads_checked++;
      if (rdata !== expected) begin
        errors++;
        if (errors < 10) $display("ERROR %m: rdata %h, expected %h", rdata, expected);
      end
    end

    choice = $urandom_range(99);
    en    = active && choice < 80;
    we    = choice < 35;
    addr  = ADDR_W'(random_address());
    wdata = random_word();
    if ($urandom_range(99) < 2) window_base = $urandom_range(DEPTH - 1);
  end

  always @(posedge clk) begin
    pending <= 1'b0;
    if (en && !we && written[addr]) begin
      pending  <= 1'b1;
      expected <= model[addr];
    end
    if (en && we) begin
      model[addr]   <= wdata;
      written[addr] <= 1'b1;
      writes++;
    end
  end

endmodule

module tb_ram_1r1w_lane #(
    parameter int WIDTH      = 32,
    parameter int DEPTH      = 64,
    parameter int MACRO_KIND = 0
) (
    input logic clk,
    input logic active
);

  localparam int ADDR_W = $clog2(DEPTH);

  logic              we = 1'b0;
  logic [ADDR_W-1:0] waddr = '0;
  logic [ WIDTH-1:0] wdata = '0;
  logic              re = 1'b0;
  logic [ADDR_W-1:0] raddr = '0;
  logic [ WIDTH-1:0] rdata;

  logic [ WIDTH-1:0] model             [DEPTH];
  bit                written           [DEPTH];
  bit                pending = 1'b0;
  logic [ WIDTH-1:0] expected;
  int                window_base = 0;
  int                errors = 0;
  int                reads_checked = 0;
  int                writes = 0;

  hfh_ram_1r1w #(
      .WIDTH     (WIDTH),
      .DEPTH     (DEPTH),
      .MACRO_KIND(MACRO_KIND)
  ) u_dut (
      .clk  (clk),
      .we   (we),
      .waddr(waddr),
      .wdata(wdata),
      .re   (re),
      .raddr(raddr),
      .rdata(rdata)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int i = 0; i < WIDTH; i += 32) word = (word << 32) | WIDTH'($urandom);
    return word;
  endfunction

  function automatic int random_address();
    if ($urandom_range(99) < 10) return $urandom_range(DEPTH - 1);
    return (window_base + $urandom_range(7)) % DEPTH;
  endfunction

  // A read never meets a write of the same address, which the wrapper leaves undefined.
  always @(negedge clk) begin
    if (pending) begin
      reads_checked++;
      if (rdata !== expected) begin
        errors++;
        if (errors < 10) $display("ERROR %m: rdata %h, expected %h", rdata, expected);
      end
    end

    we    = active && $urandom_range(99) < 50;
    waddr = ADDR_W'(random_address());
    wdata = random_word();
    re    = active && $urandom_range(99) < 60;
    raddr = ADDR_W'(random_address());
    if (we && re && raddr == waddr) re = 1'b0;
    if ($urandom_range(99) < 2) window_base = $urandom_range(DEPTH - 1);
  end

  always @(posedge clk) begin
    pending <= 1'b0;
    if (re && written[raddr]) begin
      pending  <= 1'b1;
      expected <= model[raddr];
    end
    if (we) begin
      model[waddr]   <= wdata;
      written[waddr] <= 1'b1;
      writes++;
    end
  end

endmodule

module tb_ram;

  localparam int CYCLES = 40000;

  logic clk = 1'b0;
  logic active = 1'b0;
  int   cycles = 0;
  int   errors = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > 2 * CYCLES) begin
      $display("TEST FAIL watchdog at cycle %0d", cycles);
      $finish;
    end
  end

  // SINGLE-PORT CONFIGURATIONS
  tb_ram_sp_lane #(
      .WIDTH(8),
      .DEPTH(16)
  ) u_sp_0 (
      .clk(clk),
      .active(active)
  );
  tb_ram_sp_lane #(
      .WIDTH(64),
      .DEPTH(64)
  ) u_sp_1 (
      .clk(clk),
      .active(active)
  );
  tb_ram_sp_lane #(
      .WIDTH(65),
      .DEPTH(64)
  ) u_sp_2 (
      .clk(clk),
      .active(active)
  );
  tb_ram_sp_lane #(
      .WIDTH(300),
      .DEPTH(300),
      .MACRO_KIND(1)
  ) u_sp_3 (
      .clk(clk),
      .active(active)
  );
  tb_ram_sp_lane #(
      .WIDTH(260),
      .DEPTH(130),
      .MACRO_KIND(2)
  ) u_sp_4 (
      .clk(clk),
      .active(active)
  );
  tb_ram_sp_lane #(
      .WIDTH(129),
      .DEPTH(257),
      .MACRO_KIND(3)
  ) u_sp_5 (
      .clk(clk),
      .active(active)
  );
  tb_ram_sp_lane #(
      .WIDTH(64),
      .DEPTH(512),
      .MACRO_KIND(4)
  ) u_sp_6 (
      .clk(clk),
      .active(active)
  );
  tb_ram_sp_lane #(
      .WIDTH(40),
      .DEPTH(2100),
      .MACRO_KIND(5)
  ) u_sp_7 (
      .clk(clk),
      .active(active)
  );
  tb_ram_sp_lane #(
      .WIDTH(256),
      .DEPTH(8192)
  ) u_sp_8 (
      .clk(clk),
      .active(active)
  );
  tb_ram_sp_lane #(
      .WIDTH(72),
      .DEPTH(100)
  ) u_sp_9 (
      .clk(clk),
      .active(active)
  );
  tb_ram_sp_lane #(
      .WIDTH(100),
      .DEPTH(256),
      .MACRO_KIND(4)
  ) u_sp_10 (
      .clk(clk),
      .active(active)
  );

  // 1R1W CONFIGURATIONS
  tb_ram_1r1w_lane #(
      .WIDTH(16),
      .DEPTH(32)
  ) u_rf_0 (
      .clk(clk),
      .active(active)
  );
  tb_ram_1r1w_lane #(
      .WIDTH(100),
      .DEPTH(200),
      .MACRO_KIND(1)
  ) u_rf_1 (
      .clk(clk),
      .active(active)
  );
  tb_ram_1r1w_lane #(
      .WIDTH(64),
      .DEPTH(100),
      .MACRO_KIND(2)
  ) u_rf_2 (
      .clk(clk),
      .active(active)
  );
  tb_ram_1r1w_lane #(
      .WIDTH(50),
      .DEPTH(100),
      .MACRO_KIND(3)
  ) u_rf_3 (
      .clk(clk),
      .active(active)
  );
  tb_ram_1r1w_lane #(
      .WIDTH(1024),
      .DEPTH(185)
  ) u_rf_4 (
      .clk(clk),
      .active(active)
  );
  tb_ram_1r1w_lane #(
      .WIDTH(64),
      .DEPTH(128)
  ) u_rf_5 (
      .clk(clk),
      .active(active)
  );
  tb_ram_1r1w_lane #(
      .WIDTH(100),
      .DEPTH(50),
      .MACRO_KIND(1)
  ) u_rf_6 (
      .clk(clk),
      .active(active)
  );

  // Tile counts worked out by hand from the macro sizes and the area rule.
  task automatic check_instances(string name, int unsigned expected);
    int unsigned actual;
    actual = hfh_macro_model_pkg::instance_count(name);
    if (actual != expected) begin
      errors++;
      $display("ERROR %s: %0d instances, expected %0d", name, actual, expected);
    end
  endtask

  initial begin
    int seed;
    int reads;
    int lane_errors;
    bit macros;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
`ifdef HFH_ASAP7_MACROS
    macros = 1'b1;
`else
    macros = 1'b0;
`endif

    // Model instances register themselves in their own initial blocks at time zero.
    #1;
    check_instances("fakeram7_256x256", macros ? 36 : 0);
    check_instances("fakeram7_64x256", macros ? 6 : 0);
    check_instances("fakeram_256x128", macros ? 6 : 0);
    check_instances("fakeram_256x64", macros ? 4 : 0);
    check_instances("fakeram7_2048x39", macros ? 4 : 0);
    check_instances("fakeregfile_128x64", macros ? 39 : 0);
    check_instances("fakeregfile_64x64", macros ? 2 : 0);
    check_instances("fakeregfile_32x46", macros ? 8 : 0);

    repeat (4) @(posedge clk);
    active = 1'b1;
    repeat (CYCLES) @(posedge clk);
    active = 1'b0;
    repeat (4) @(posedge clk);

    lane_errors = u_sp_0.errors + u_sp_1.errors + u_sp_2.errors + u_sp_3.errors + u_sp_4.errors +
        u_sp_5.errors + u_sp_6.errors + u_sp_7.errors + u_sp_8.errors + u_sp_9.errors +
        u_sp_10.errors + u_rf_0.errors + u_rf_1.errors + u_rf_2.errors + u_rf_3.errors +
        u_rf_4.errors + u_rf_5.errors + u_rf_6.errors;
    reads = u_sp_0.reads_checked + u_sp_3.reads_checked + u_sp_7.reads_checked +
        u_sp_8.reads_checked + u_rf_0.reads_checked + u_rf_3.reads_checked + u_rf_4.reads_checked;
    errors += lane_errors;
    $display("mode %s, reads checked in sampled lanes %0d", macros ? "macro" : "behavioral", reads);
    if (u_sp_8.reads_checked < 1000 || u_rf_4.reads_checked < 1000 || u_sp_7.reads_checked < 1000) begin
      $display("TEST FAIL too few reads checked");
    end else if (errors == 0) begin
      $display("TEST PASS %0d cycles", cycles);
    end else begin
      $display("TEST FAIL %0d errors", errors);
    end
    $finish;
  end

endmodule
