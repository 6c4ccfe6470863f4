// AXI4-Stream source rules, instantiated or bound by each unit on its own ports.

module hfh_axis_chk #(
    parameter int DATA_W     = 64,
    parameter int KEEP_W     = DATA_W / 8,
    parameter int USER_W     = 1,
    parameter int ID_W       = 1,
    parameter bit CHECK_KEEP = 1'b0         // TKEEP contiguous from byte 0 and never zero
) (
    input logic              clk,
    input logic              rst_n,
    input logic              clear,   // tie low where the stream is not cleared
    input logic              tvalid,
    input logic              tready,
    input logic [DATA_W-1:0] tdata,
    input logic [KEEP_W-1:0] tkeep,
    input logic              tlast,
    input logic [USER_W-1:0] tuser,
    input logic [  ID_W-1:0] tid
);

  function automatic bit keep_contiguous(logic [KEEP_W-1:0] keep);
    logic [KEEP_W:0] plus_one;
    plus_one = {1'b0, keep} + 1'b1;
    return keep[0] && ((plus_one & {1'b0, keep}) == '0);
  endfunction

  // HANDSHAKE
  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(tvalid))
  else $error("%m: TVALID unknown");

  a_ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid |-> !$isunknown(tready))
  else $error("%m: TREADY unknown while TVALID is high");

  a_valid_hold :
  assert property (@(posedge clk) disable iff (!rst_n || clear) (tvalid && !tready) |=> tvalid)
  else $error("%m: TVALID dropped before TREADY");

  a_payload_stable :
  assert property (@(posedge clk) disable iff (!rst_n || clear) (tvalid && !tready) |=> $stable(
      {tdata, tkeep, tlast, tuser, tid}
  ))
  else $error("%m: payload changed before TREADY");

  // KEEP
  if (CHECK_KEEP) begin : g_keep
    a_keep_contiguous :
    assert property (@(posedge clk) disable iff (!rst_n) tvalid |-> keep_contiguous(tkeep))
    else $error("%m: TKEEP %b not contiguous from byte 0", tkeep);
  end

endmodule

// The slice's own output must keep the stream rules, so every hfh_skid carries one.
bind hfh_skid hfh_axis_chk #(
    .DATA_W(WIDTH),
    .KEEP_W(1)
) u_hfh_skid_out_chk (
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
