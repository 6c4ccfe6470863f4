// AXI4-Stream rules on every stream port of hfh_top.

module hfh_top_chk (
    input logic         clk,
    input logic         rst_n,
    input logic [ 63:0] s_a_tdata,
    input logic [  7:0] s_a_tkeep,
    input logic         s_a_tlast,
    input logic         s_a_tuser,
    input logic         s_a_tvalid,
    input logic         s_a_tready,
    input logic [ 63:0] s_b_tdata,
    input logic [  7:0] s_b_tkeep,
    input logic         s_b_tlast,
    input logic         s_b_tuser,
    input logic         s_b_tvalid,
    input logic         s_b_tready,
    input logic [ 63:0] s_r_tdata,
    input logic [  7:0] s_r_tkeep,
    input logic         s_r_tlast,
    input logic         s_r_tuser,
    input logic         s_r_tvalid,
    input logic         s_r_tready,
    input logic [ 63:0] s_rec_tdata,
    input logic [  7:0] s_rec_tkeep,
    input logic         s_rec_tlast,
    input logic         s_rec_tuser,
    input logic         s_rec_tvalid,
    input logic         s_rec_tready,
    input logic [ 63:0] m_msg_tdata,
    input logic [  7:0] m_msg_tkeep,
    input logic         m_msg_tlast,
    input logic [  2:0] m_msg_tid,
    input logic [137:0] m_msg_tuser,
    input logic         m_msg_tvalid,
    input logic         m_msg_tready,
    input logic [ 63:0] m_req_tdata,
    input logic [  7:0] m_req_tkeep,
    input logic         m_req_tlast,
    input logic         m_req_tvalid,
    input logic         m_req_tready
);

  // INPUT LINES
  hfh_axis_chk #(
      .USER_W    (1),
      .CHECK_KEEP(1'b1)
  ) u_line_a (
      .clk   (clk),
      .rst_n (rst_n),
      .clear (1'b0),
      .tvalid(s_a_tvalid),
      .tready(s_a_tready),
      .tdata (s_a_tdata),
      .tkeep (s_a_tkeep),
      .tlast (s_a_tlast),
      .tuser (s_a_tuser),
      .tid   (1'b0)
  );

  hfh_axis_chk #(
      .USER_W    (1),
      .CHECK_KEEP(1'b1)
  ) u_line_b (
      .clk   (clk),
      .rst_n (rst_n),
      .clear (1'b0),
      .tvalid(s_b_tvalid),
      .tready(s_b_tready),
      .tdata (s_b_tdata),
      .tkeep (s_b_tkeep),
      .tlast (s_b_tlast),
      .tuser (s_b_tuser),
      .tid   (1'b0)
  );

  hfh_axis_chk #(
      .USER_W    (1),
      .CHECK_KEEP(1'b1)
  ) u_line_r (
      .clk   (clk),
      .rst_n (rst_n),
      .clear (1'b0),
      .tvalid(s_r_tvalid),
      .tready(s_r_tready),
      .tdata (s_r_tdata),
      .tkeep (s_r_tkeep),
      .tlast (s_r_tlast),
      .tuser (s_r_tuser),
      .tid   (1'b0)
  );

  hfh_axis_chk #(
      .USER_W    (1),
      .CHECK_KEEP(1'b1)
  ) u_line_rec (
      .clk   (clk),
      .rst_n (rst_n),
      .clear (1'b0),
      .tvalid(s_rec_tvalid),
      .tready(s_rec_tready),
      .tdata (s_rec_tdata),
      .tkeep (s_rec_tkeep),
      .tlast (s_rec_tlast),
      .tuser (s_rec_tuser),
      .tid   (1'b0)
  );

  // OUTPUTS
  // A datapath reset waits for the output to be idle, so the message output
  // is checked through it with clear tied low.
  hfh_axis_chk #(
      .USER_W    (138),
      .ID_W      (3),
      .CHECK_KEEP(1'b1)
  ) u_msg_out (
      .clk   (clk),
      .rst_n (rst_n),
      .clear (1'b0),
      .tvalid(m_msg_tvalid),
      .tready(m_msg_tready),
      .tdata (m_msg_tdata),
      .tkeep (m_msg_tkeep),
      .tlast (m_msg_tlast),
      .tuser (m_msg_tuser),
      .tid   (m_msg_tid)
  );

  hfh_axis_chk #(
      .USER_W    (1),
      .CHECK_KEEP(1'b1)
  ) u_req_out (
      .clk   (clk),
      .rst_n (rst_n),
      .clear (1'b0),
      .tvalid(m_req_tvalid),
      .tready(m_req_tready),
      .tdata (m_req_tdata),
      .tkeep (m_req_tkeep),
      .tlast (m_req_tlast),
      .tuser (1'b0),
      .tid   (1'b0)
  );

  // NO TRANSFER IN RESET
  // Flops whose reset was already low at time 0 only reset at the first clock edge, so
  // the check starts from the second edge in reset.
  logic reset_seen_q = 1'b0;

  always @(posedge clk) reset_seen_q <= !rst_n;

  a_ready_in_reset :
  assert property (@(posedge clk) (reset_seen_q && !rst_n) |->
      !(s_a_tready || s_b_tready || s_r_tready || s_rec_tready))
  else $error("%m: input TREADY high in reset");

endmodule

bind hfh_top hfh_top_chk u_hfh_top_chk (
    .clk         (clk),
    .rst_n       (rst_sync_n),
    .s_a_tdata   (s_a_tdata),
    .s_a_tkeep   (s_a_tkeep),
    .s_a_tlast   (s_a_tlast),
    .s_a_tuser   (s_a_tuser),
    .s_a_tvalid  (s_a_tvalid),
    .s_a_tready  (s_a_tready),
    .s_b_tdata   (s_b_tdata),
    .s_b_tkeep   (s_b_tkeep),
    .s_b_tlast   (s_b_tlast),
    .s_b_tuser   (s_b_tuser),
    .s_b_tvalid  (s_b_tvalid),
    .s_b_tready  (s_b_tready),
    .s_r_tdata   (s_r_tdata),
    .s_r_tkeep   (s_r_tkeep),
    .s_r_tlast   (s_r_tlast),
    .s_r_tuser   (s_r_tuser),
    .s_r_tvalid  (s_r_tvalid),
    .s_r_tready  (s_r_tready),
    .s_rec_tdata (s_rec_tdata),
    .s_rec_tkeep (s_rec_tkeep),
    .s_rec_tlast (s_rec_tlast),
    .s_rec_tuser (s_rec_tuser),
    .s_rec_tvalid(s_rec_tvalid),
    .s_rec_tready(s_rec_tready),
    .m_msg_tdata (m_msg_tdata),
    .m_msg_tkeep (m_msg_tkeep),
    .m_msg_tlast (m_msg_tlast),
    .m_msg_tid   (m_msg_tid),
    .m_msg_tuser (m_msg_tuser),
    .m_msg_tvalid(m_msg_tvalid),
    .m_msg_tready(m_msg_tready),
    .m_req_tdata (m_req_tdata),
    .m_req_tkeep (m_req_tkeep),
    .m_req_tlast (m_req_tlast),
    .m_req_tvalid(m_req_tvalid),
    .m_req_tready(m_req_tready)
);
