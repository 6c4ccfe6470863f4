module tb_skid;

  localparam int WIDTH = 40;
  localparam int MAX_CYCLES = 200000;

  logic             clk = 1'b0;
  logic             rst_n = 1'b0;
  logic             clear = 1'b0;
  logic             s_valid = 1'b0;
  logic             s_ready;
  logic [WIDTH-1:0] s_data = '0;
  logic             m_valid;
  logic             m_ready = 1'b0;
  logic [WIDTH-1:0] m_data;

  logic [WIDTH-1:0] model                                                       [$];
  int               valid_percent = 50;
  int               ready_percent = 50;
  bit               fresh = 1'b1;
  bit               taken = 1'b0;  // the source's word went in at the last edge
  int               cycles = 0;
  int               errors = 0;
  int               accepted = 0;
  int               delivered = 0;
  int               first_cycle_checks = 0;
  int               stalled_full = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > MAX_CYCLES) begin
      $display("TEST FAIL watchdog at cycle %0d", cycles);
      $finish;
    end
  end

  hfh_skid #(
      .WIDTH(WIDTH)
  ) u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (clear),
      .s_valid(s_valid),
      .s_ready(s_ready),
      .s_data (s_data),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data (m_data)
  );

  hfh_axis_chk #(
      .DATA_W(WIDTH),
      .KEEP_W(1)
  ) u_chk_in (
      .clk   (clk),
      .rst_n (rst_n),
      .clear (clear),
      .tvalid(s_valid),
      .tready(s_ready),
      .tdata (s_data),
      .tkeep (1'b1),
      .tlast (1'b0),
      .tuser (1'b0),
      .tid   (1'b0)
  );

  hfh_axis_chk #(
      .DATA_W(WIDTH),
      .KEEP_W(1)
  ) u_chk_out (
      .clk   (clk),
      .rst_n (rst_n),
      .clear (clear),
      .tvalid(m_valid),
      .tready(m_ready),
      .tdata (m_data),
      .tkeep (1'b1),
      .tlast (1'b0),
      .tuser (1'b0),
      .tid   (1'b0)
  );

  task automatic fail(string text);
    errors++;
    if (errors < 20) $display("ERROR at %0t: %s", $time, text);
  endtask

  // CHECK AND DRIVE
  // The source keeps its word until it is taken, as AXI4-Stream requires.
  always @(negedge clk) begin
    if (!rst_n || fresh) begin
      if (s_ready !== 1'b0) fail("s_ready high in or right after reset or clear");
      if (m_valid !== 1'b0) fail("m_valid high in or right after reset or clear");
      if (rst_n) first_cycle_checks++;
    end else begin
      if (m_valid !== (model.size() != 0))
        fail($sformatf("m_valid %b with %0d words", m_valid, model.size()));
      if (s_ready !== (model.size() < 2))
        fail($sformatf("s_ready %b with %0d words", s_ready, model.size()));
      if (m_valid && m_data !== model[0])
        fail($sformatf("m_data %h, expected %h", m_data, model[0]));
    end
    if (model.size() == 2 && !m_ready) stalled_full++;

    if (!rst_n) begin
      s_valid = 1'b0;
    end else if (!s_valid || taken) begin
      s_valid = ($urandom_range(99) < valid_percent);
      s_data  = WIDTH'({$urandom, $urandom});
    end
    m_ready = ($urandom_range(99) < ready_percent);
  end

  // MODEL
  always @(posedge clk or negedge rst_n) begin
    taken = rst_n && s_valid && s_ready;
    if (!rst_n) begin
      model.delete();
      fresh = 1'b1;
    end else if (clear) begin
      model.delete();
      fresh = 1'b1;
      taken = 1'b1;
    end else begin
      if (m_valid && m_ready) begin
        void'(model.pop_front());
        delivered++;
      end
      if (s_valid && s_ready) begin
        model.push_back(s_data);
        accepted++;
      end
      fresh = 1'b0;
    end
  end

  task automatic run_phase(int cycles_in_phase, int valid_rate, int ready_rate);
    valid_percent = valid_rate;
    ready_percent = ready_rate;
    repeat (cycles_in_phase) @(posedge clk);
  endtask

  task automatic pulse_reset(int cycles_low);
    @(negedge clk);
    #2 rst_n = 1'b0;
    repeat (cycles_low) @(posedge clk);
    #3 rst_n = 1'b1;
  endtask

  // Clear drops the word the source offers in that cycle, so the source moves on too.
  task automatic pulse_clear();
    @(negedge clk);
    #1 clear = 1'b1;
    @(negedge clk);
    #1 clear = 1'b0;
  endtask

  initial begin
    int seed;
    int delivered_start;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    repeat (3) @(posedge clk);
    #3 rst_n = 1'b1;

    // FULL THROUGHPUT
    run_phase(20, 100, 100);
    delivered_start = delivered;
    run_phase(500, 100, 100);
    if (delivered - delivered_start != 500)
      fail($sformatf("%0d words in 500 cycles at full rate", delivered - delivered_start));

    // RANDOM BACKPRESSURE
    for (int round = 0; round < 60; round++) begin
      run_phase(400, 50 + round % 50, 100 - round % 70);
      run_phase(200, 90, 10);
      run_phase(200, 10, 90);
      if (round % 4 < 2) run_phase(10, 100, 0);
      if (round % 2 == 0) pulse_clear();
      else pulse_reset(1 + round % 3);
      run_phase(100, 100, 100);
      if (round % 3 == 0) pulse_reset(1);
    end
    run_phase(100, 0, 100);

    $display("accepted %0d, delivered %0d, full stall cycles %0d, first-cycle checks %0d",
             accepted, delivered, stalled_full, first_cycle_checks);
    if (stalled_full == 0 || first_cycle_checks < 60) begin
      $display("TEST FAIL coverage: full stall or first-cycle cases not reached");
    end else if (errors == 0) begin
      $display("TEST PASS %0d cycles", cycles);
    end else begin
      $display("TEST FAIL %0d errors", errors);
    end
    $finish;
  end

endmodule
