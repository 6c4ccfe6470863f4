module tb_fifo_lane #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input int   push_percent,
    input int   pop_percent
);

  localparam int ADDR_W = $clog2(DEPTH);

  logic             push;
  logic [WIDTH-1:0] push_data;
  logic             full;
  logic             pop;
  logic [WIDTH-1:0] pop_data;
  logic             empty;
  logic [ ADDR_W:0] count;

  logic [WIDTH-1:0] model                                             [$];
  bit               fresh = 1'b1;  // first cycle after reset or clear
  int               errors = 0;
  int               pushes = 0;
  int               pops = 0;
  int               full_cycles = 0;
  int               first_cycle_checks = 0;

  hfh_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .push     (push),
      .push_data(push_data),
      .full     (full),
      .pop      (pop),
      .pop_data (pop_data),
      .empty    (empty),
      .count    (count)
  );

  task automatic fail(string text);
    errors++;
    if (errors < 20) $display("ERROR %m at %0t: %s", $time, text);
  endtask

  // CHECK AND DRIVE
  always @(negedge clk) begin
    logic expect_full;
    expect_full = fresh || !rst_n || model.size() == DEPTH;
    if (full !== expect_full) fail($sformatf("full %b, expected %b", full, expect_full));
    if (empty !== (model.size() == 0))
      fail($sformatf("empty %b with %0d words", empty, model.size()));
    if (count !== (ADDR_W + 1)'(model.size()))
      fail($sformatf("count %0d, expected %0d", count, model.size()));
    if (!empty && model.size() != 0 && pop_data !== model[0])
      fail($sformatf("pop_data %h, expected %h", pop_data, model[0]));
    if (full && model.size() == DEPTH) full_cycles++;
    if (fresh && rst_n) first_cycle_checks++;

    push      = rst_n && !full && ($urandom_range(99) < push_percent);
    push_data = WIDTH'({$urandom, $urandom, $urandom});
    pop       = rst_n && !empty && ($urandom_range(99) < pop_percent);
  end

  // MODEL
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model.delete();
      fresh = 1'b1;
    end else if (clear) begin
      model.delete();
      fresh = 1'b1;
    end else begin
      if (pop) begin
        void'(model.pop_front());
        pops++;
      end
      if (push) begin
        model.push_back(push_data);
        pushes++;
      end
      fresh = 1'b0;
    end
  end

endmodule

module tb_fifo;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic clear = 1'b0;
  int   push_percent = 50;
  int   pop_percent = 50;
  int   cycles = 0;

  localparam int MAX_CYCLES = 200000;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > MAX_CYCLES) begin
      $display("TEST FAIL watchdog at cycle %0d", cycles);
      $finish;
    end
  end

  tb_fifo_lane #(
      .WIDTH(8),
      .DEPTH(2)
  ) u_lane_2 (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .push_percent(push_percent),
      .pop_percent (pop_percent)
  );

  tb_fifo_lane #(
      .WIDTH(37),
      .DEPTH(4)
  ) u_lane_4 (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .push_percent(push_percent),
      .pop_percent (pop_percent)
  );

  tb_fifo_lane #(
      .WIDTH(64),
      .DEPTH(16)
  ) u_lane_16 (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .push_percent(push_percent),
      .pop_percent (pop_percent)
  );

  tb_fifo_lane #(
      .WIDTH(1),
      .DEPTH(64)
  ) u_lane_64 (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .push_percent(push_percent),
      .pop_percent (pop_percent)
  );

  task automatic run_phase(int cycles_in_phase, int push_rate, int pop_rate);
    push_percent = push_rate;
    pop_percent  = pop_rate;
    repeat (cycles_in_phase) @(posedge clk);
  endtask

  // Reset is asserted and released away from clock edges.
  task automatic pulse_reset(int cycles_low);
    @(negedge clk);
    #2 rst_n = 1'b0;
    repeat (cycles_low) @(posedge clk);
    #3 rst_n = 1'b1;
  endtask

  task automatic pulse_clear();
    @(negedge clk);
    clear = 1'b1;
    @(negedge clk);
    clear = 1'b0;
  endtask

  initial begin
    int seed;
    int errors;
    int first_checks;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    repeat (3) @(posedge clk);
    #3 rst_n = 1'b1;

    for (int round = 0; round < 40; round++) begin
      run_phase(300, 90, 20);
      run_phase(300, 20, 90);
      run_phase(300, 60, 60);
      run_phase(200, 100, 100);
      run_phase(100 + round, 70, 40);
      if (round % 2 == 0) pulse_clear();
      else pulse_reset(1 + round % 4);
      run_phase(50, 95, 5);
      if (round % 3 == 0) pulse_reset(2);
      else pulse_clear();
    end
    run_phase(200, 0, 100);

    errors = u_lane_2.errors + u_lane_4.errors + u_lane_16.errors + u_lane_64.errors;
    first_checks = u_lane_2.first_cycle_checks + u_lane_64.first_cycle_checks;
    $display("pushes %0d/%0d/%0d/%0d, cycles full %0d/%0d/%0d/%0d, first-cycle checks %0d",
             u_lane_2.pushes, u_lane_4.pushes, u_lane_16.pushes, u_lane_64.pushes,
             u_lane_2.full_cycles, u_lane_4.full_cycles, u_lane_16.full_cycles,
             u_lane_64.full_cycles, first_checks);
    if (u_lane_64.full_cycles == 0 || u_lane_2.full_cycles == 0 || first_checks < 80) begin
      $display("TEST FAIL coverage: full or first-cycle cases not reached");
    end else if (errors == 0) begin
      $display("TEST PASS %0d cycles", cycles);
    end else begin
      $display("TEST FAIL %0d errors", errors);
    end
    $finish;
  end

endmodule
