// Protocol and occupancy assertions for hfh_fifo.

module hfh_fifo_chk #(
    parameter int WIDTH  = 8,
    parameter int DEPTH  = 4,
    parameter int ADDR_W = 2
) (
    input logic             clk,
    input logic             rst_n,
    input logic             clear,
    input logic             push,
    input logic             full,
    input logic             pop,
    input logic [WIDTH-1:0] pop_data,
    input logic             empty,
    input logic [ ADDR_W:0] count
);

  // PARAMETERS
  initial begin
    assert (DEPTH >= 2 && (DEPTH & (DEPTH - 1)) == 0)
    else $error("%m: DEPTH %0d is not a power of two of at least 2", DEPTH);
    assert (ADDR_W >= $clog2(DEPTH))
    else $error("%m: ADDR_W %0d is too small for DEPTH %0d", ADDR_W, DEPTH);
  end

  // HANDSHAKE
  a_push_full :
  assert property (@(posedge clk) disable iff (!rst_n) !(push && full))
  else $error("%m: push while full");

  a_pop_empty :
  assert property (@(posedge clk) disable iff (!rst_n) !(pop && empty))
  else $error("%m: pop while empty");

  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({push, pop, clear}))
  else $error("%m: push, pop or clear unknown");

  // OCCUPANCY
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= DEPTH)
  else $error("%m: count %0d above depth", count);

  a_empty_count :
  assert property (@(posedge clk) disable iff (!rst_n) empty == (count == 0))
  else $error("%m: empty flag disagrees with count %0d", count);

  a_full_count :
  assert property (@(posedge clk) disable iff (!rst_n) (count == DEPTH) |-> full)
  else $error("%m: count at depth without full");

  // HEAD
  a_head_stable :
  assert property (@(posedge clk) disable iff (!rst_n) (!empty && !pop && !clear) |=> $stable(
      pop_data
  ))
  else $error("%m: head word changed without a pop");

endmodule

bind hfh_fifo hfh_fifo_chk #(
    .WIDTH (WIDTH),
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_hfh_fifo_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .clear   (clear),
    .push    (push),
    .full    (full),
    .pop     (pop),
    .pop_data(pop_data),
    .empty   (empty),
    .count   (count)
);
