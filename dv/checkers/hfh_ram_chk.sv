// Access assertions for the RAM wrappers hfh_ram_sp and hfh_ram_1r1w.

module hfh_ram_sp_chk #(
    parameter int DEPTH  = 256,
    parameter int ADDR_W = 8
) (
    input logic              clk,
    input logic              en,
    input logic              we,
    input logic [ADDR_W-1:0] addr
);

  // The wrapper has no reset, so checks start after a few edges, when the caller's reset
  // has forced its enables low.
  int unsigned edges = 0;
  always @(posedge clk) if (edges < 2) edges <= edges + 1;

  initial begin
    assert (DEPTH >= 1 && DEPTH <= (1 << ADDR_W))
    else $error("%m: DEPTH %0d does not fit ADDR_W %0d", DEPTH, ADDR_W);
  end

  a_control_known :
  assert property (@(posedge clk) disable iff (edges < 2) !$isunknown(
      en
  ) && (!en || !$isunknown(
      {we, addr}
  )))
  else $error("%m: enable, write or address unknown");

  a_addr_range :
  assert property (@(posedge clk) disable iff (edges < 2) en |-> (addr < DEPTH))
  else $error("%m: address %0d beyond depth %0d", addr, DEPTH);

endmodule

module hfh_ram_1r1w_chk #(
    parameter int DEPTH  = 64,
    parameter int ADDR_W = 6
) (
    input logic              clk,
    input logic              we,
    input logic [ADDR_W-1:0] waddr,
    input logic              re,
    input logic [ADDR_W-1:0] raddr
);

  int unsigned edges = 0;
  always @(posedge clk) if (edges < 2) edges <= edges + 1;

  initial begin
    assert (DEPTH >= 1 && DEPTH <= (1 << ADDR_W))
    else $error("%m: DEPTH %0d does not fit ADDR_W %0d", DEPTH, ADDR_W);
  end

  a_control_known :
  assert property (@(posedge clk) disable iff (edges < 2) !$isunknown(
      {we, re}
  ) && (!we || !$isunknown(
      waddr
  )) && (!re || !$isunknown(
      raddr
  )))
  else $error("%m: enable or address unknown");

  a_waddr_range :
  assert property (@(posedge clk) disable iff (edges < 2) we |-> (waddr < DEPTH))
  else $error("%m: write address %0d beyond depth %0d", waddr, DEPTH);

  a_raddr_range :
  assert property (@(posedge clk) disable iff (edges < 2) re |-> (raddr < DEPTH))
  else $error("%m: read address %0d beyond depth %0d", raddr, DEPTH);

  // The read data of a same-address read and write is undefined in the macro, so callers
  // must bypass instead of issuing both.
  a_same_address :
  assert property (@(posedge clk) disable iff (edges < 2) !(we && re && (waddr == raddr)))
  else $error("%m: read and write of address %0d in one cycle", raddr);

endmodule

bind hfh_ram_sp hfh_ram_sp_chk #(
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_hfh_ram_sp_chk (
    .clk (clk),
    .en  (en),
    .we  (we),
    .addr(addr)
);

bind hfh_ram_1r1w hfh_ram_1r1w_chk #(
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_hfh_ram_1r1w_chk (
    .clk  (clk),
    .we   (we),
    .waddr(waddr),
    .re   (re),
    .raddr(raddr)
);
