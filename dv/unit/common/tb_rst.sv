module tb_rst;

  logic clk = 1'b0;
  logic rst_n_in = 1'b0;
  logic rst_n_out_2;
  logic rst_n_out_3;
  int   errors = 0;

  always #5 clk = ~clk;

  hfh_rst_sync u_sync_2 (
      .clk      (clk),
      .rst_n_in (rst_n_in),
      .rst_n_out(rst_n_out_2)
  );

  hfh_rst_sync #(
      .STAGES(3)
  ) u_sync_3 (
      .clk      (clk),
      .rst_n_in (rst_n_in),
      .rst_n_out(rst_n_out_3)
  );

  task automatic fail(string text);
    errors++;
    $display("ERROR at %0t: %s", $time, text);
  endtask

  // Release is counted in rising edges until each output goes high.
  task automatic release_and_count(int offset);
    int edges = 0;
    int seen_2 = -1;
    int seen_3 = -1;
    @(negedge clk);
    #(offset) rst_n_in = 1'b1;
    #0;
    if (rst_n_out_2 !== 1'b0 || rst_n_out_3 !== 1'b0) fail("output released with the input");
    while (edges < 6) begin
      @(posedge clk);
      edges++;
      #1;
      if (seen_2 < 0 && rst_n_out_2 === 1'b1) seen_2 = edges;
      if (seen_3 < 0 && rst_n_out_3 === 1'b1) seen_3 = edges;
    end
    if (seen_2 != 2) fail($sformatf("2-stage release after %0d edges", seen_2));
    if (seen_3 != 3) fail($sformatf("3-stage release after %0d edges", seen_3));
  endtask

  // Assertion must reach the output with no clock edge.
  task automatic assert_between_edges(int offset);
    @(negedge clk);
    #(offset) rst_n_in = 1'b0;
    #1;
    if (rst_n_out_2 !== 1'b0 || rst_n_out_3 !== 1'b0) fail("output not asserted asynchronously");
  endtask

  initial begin
    int watchdog_cycles = 0;
    fork
      begin
        repeat (3) @(posedge clk);
        for (int round = 0; round < 20; round++) begin
          release_and_count(1 + round % 4);
          repeat (round % 3) @(posedge clk);
          assert_between_edges(1 + (round * 3) % 4);
          repeat (1 + round % 2) @(posedge clk);
        end
      end
      begin
        repeat (1000) @(posedge clk);
        fail("watchdog");
      end
    join_any
    disable fork;
    if (errors == 0) $display("TEST PASS");
    else $display("TEST FAIL %0d errors", errors);
    $finish;
  end

endmodule
