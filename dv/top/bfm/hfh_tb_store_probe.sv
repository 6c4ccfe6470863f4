`timescale 1ps / 1ps

module hfh_tb_store_probe (
    input logic       clk,
    input logic       rst_n,
    input logic       st_done_valid,
    input logic [9:0] st_done_handle,
    input logic       st_done_ok
);

  int fd;

  initial begin
    #1;
    fd = $fopen({tb_top.dir, "/store_probe.txt"}, "w");
    if (fd == 0) tb_top.fail("cannot open store_probe.txt");
  end

  always @(posedge clk) begin
    if (rst_n && fd != 0 && st_done_valid) begin
      $fdisplay(fd, "%0d S %0d %0d", tb_top.cycle, st_done_handle, st_done_ok);
    end
  end

endmodule

bind hfh_hold_store hfh_tb_store_probe u_tb_store_probe (
    .clk           (clk),
    .rst_n         (rst_n),
    .st_done_valid (st_done_valid),
    .st_done_handle(st_done_handle),
    .st_done_ok    (st_done_ok)
);
