// Output, done and lane buffer assertions for hfh_msg.

module hfh_msg_chk #(
    parameter int LANES = 6,
    parameter int USER_W = 138,
    parameter int BUF_DEPTH = 512
) (
    input logic                clk,
    input logic                rst_n,
    input logic                clear,
    input logic                quiesce,
    input logic [        63:0] m_tdata,
    input logic [         7:0] m_tkeep,
    input logic                m_tlast,
    input logic [         2:0] m_tid,
    input logic [  USER_W-1:0] m_tuser,
    input logic                m_tvalid,
    input logic                m_tready,
    input logic [   LANES-1:0] dec_valid,
    input logic [ LANES*2-1:0] dec_action,
    input logic [   LANES-1:0] done_valid,
    input logic [ LANES*6-1:0] done_channel,
    input logic                msg_idle,
    input logic [        38:0] msg_event,
    input logic [   LANES-1:0] in_dropped,
    input logic [LANES*10-1:0] ram_count,
    input logic [LANES*10-1:0] credit,
    input logic [   LANES-1:0] ram_write,
    input logic [   LANES-1:0] admit_valid,
    input logic [   LANES-1:0] admit_divert,
    input logic [   LANES-1:0] admit_follow,
    input logic [   LANES-1:0] lane_quiet
);

  localparam int U_CANCEL = 136;
  localparam int U_GAP = 135;
  localparam int U_SESSION = 137;
  localparam int ACT_DIRECT = 1;

  // AXI4-STREAM RULES
  hfh_axis_chk #(
      .DATA_W    (64),
      .USER_W    (USER_W),
      .ID_W      (3),
      .CHECK_KEEP(1'b1)
  ) u_axis (
      .clk   (clk),
      .rst_n (rst_n),
      .clear (clear),
      .tvalid(m_tvalid),
      .tready(m_tready),
      .tdata (m_tdata),
      .tkeep (m_tkeep),
      .tlast (m_tlast),
      .tuser (m_tuser),
      .tid   (m_tid)
  );

  a_keep_full :
  assert property (@(posedge clk) disable iff (!rst_n) (m_tvalid && !m_tlast) |-> m_tkeep == 8'hFF)
  else $error("%m: TKEEP %02x on a beat that is not the last", m_tkeep);

  a_tid_range :
  assert property (@(posedge clk) disable iff (!rst_n) m_tvalid |-> m_tid < LANES)
  else $error("%m: TID %0d out of range", m_tid);

  a_output_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_tvalid |-> !$isunknown(
      {m_tdata, m_tkeep, m_tlast, m_tid, m_tuser}
  ))
  else $error("%m: unknown bits on a valid output beat");

  a_status_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {done_valid, msg_idle, msg_event, admit_valid, admit_divert, admit_follow}
  ))
  else $error("%m: unknown done, idle or event output");

  // CANCEL RECORD
  a_cancel_single :
  assert property (@(posedge clk) disable iff (!rst_n) (m_tvalid && m_tuser[U_CANCEL]) |->
      (m_tlast && m_tkeep == 8'hFF && !m_tuser[U_GAP] && !m_tuser[U_SESSION]))
  else $error("%m: cancel record is not a single full beat without gap or session");

  // WHOLE MESSAGES PER TID
  logic [ LANES-1:0] mid_q;
  logic [USER_W-1:0] user_q[LANES];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mid_q <= '0;
    end else if (clear) begin
      mid_q <= '0;
    end else if (m_tvalid && m_tready && m_tid < LANES) begin
      mid_q[m_tid]  <= !m_tlast;
      user_q[m_tid] <= m_tuser;
    end
  end

  a_user_stable :
  assert property (@(posedge clk) disable iff (!rst_n || clear) (m_tvalid && m_tid < LANES &&
      mid_q[m_tid]) |-> (m_tuser == user_q[m_tid]))
  else $error("%m: TUSER of TID %0d changed inside a message", m_tid);

  a_idle_between :
  assert property (@(posedge clk) disable iff (!rst_n) msg_idle |-> (!m_tvalid && mid_q == '0))
  else $error("%m: msg_idle high while a message is partly sent");

  a_clear_idle :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      clear
  ) |-> $past(
      msg_idle
  ) || !$past(
      quiesce
  ))
  else $error("%m: clear started while a message was partly sent");

  a_clear_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      clear
  ) |-> $past(
      &lane_quiet
  ) || !$past(
      quiesce
  ))
  else $error("%m: clear started while a packet waited for its check or a cancel record was unsent");

  // DONE PULSES AND ADMISSION REPORTS
  int unsigned directs[LANES];
  int unsigned dones  [LANES];
  int unsigned admits [LANES];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int l = 0; l < LANES; l++) begin
        directs[l] <= 0;
        dones[l]   <= 0;
        admits[l]  <= 0;
      end
    end else if (clear) begin
      for (int l = 0; l < LANES; l++) begin
        directs[l] <= 0;
        dones[l]   <= 0;
        admits[l]  <= 0;
      end
    end else begin
      for (int l = 0; l < LANES; l++) begin
        directs[l] <= directs[l] + (dec_valid[l] && dec_action[l*2+:2] == ACT_DIRECT);
        dones[l]   <= dones[l] + done_valid[l];
        admits[l]  <= admits[l] + admit_valid[l];
      end
    end
  end

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    a_done_once :
    assert property (@(posedge clk) disable iff (!rst_n || clear) dones[l] <= directs[l])
    else $error("%m: lane %0d sent more done pulses than it got direct packets", l);

    a_admit_once :
    assert property (@(posedge clk) disable iff (!rst_n || clear) admits[l] <= directs[l])
    else $error("%m: lane %0d reported more admissions than it got direct packets", l);

    a_admit_before_done :
    assert property (@(posedge clk) disable iff (!rst_n || clear) dones[l] <= admits[l])
    else $error("%m: lane %0d sent a done pulse before the packet's admission report", l);

    a_divert_valid :
    assert property (@(posedge clk) disable iff (!rst_n) admit_divert[l] |-> admit_valid[l])
    else $error("%m: lane %0d divert without an admission report", l);

    a_follow_divert :
    assert property (@(posedge clk) disable iff (!rst_n) admit_follow[l] |-> admit_divert[l])
    else $error("%m: lane %0d follow report without a diversion", l);

    // Lanes 4 and 5 wait for buffer space, so hold never gets a diversion from them.
    if (l >= 4) begin : g_side
      a_side_no_divert :
      assert property (@(posedge clk) disable iff (!rst_n) !admit_divert[l])
      else $error("%m: stalling lane %0d diverted a packet", l);

      a_side_no_follow :
      assert property (@(posedge clk) disable iff (!rst_n) !admit_follow[l])
      else $error("%m: stalling lane %0d reported a follow diversion", l);
    end

    // LANE BUFFER
    a_buffer_range :
    assert property (@(posedge clk) disable iff (!rst_n) ram_count[l*10+:10] <= BUF_DEPTH &&
        credit[l*10+:10] <= BUF_DEPTH)
    else $error("%m: lane %0d buffer count or credit out of range", l);

    a_buffer_overflow :
    assert property (@(posedge clk) disable iff (!rst_n) ram_write[l] |-> ram_count[l*10+:10] <
        BUF_DEPTH)
    else $error("%m: lane %0d buffer written while full", l);

    a_input_drop :
    assert property (@(posedge clk) disable iff (!rst_n) !in_dropped[l])
    else $error("%m: lane %0d dropped an input beat at a full queue", l);
  end

endmodule

bind hfh_msg hfh_msg_chk u_hfh_msg_chk (
    .clk(clk),
    .rst_n(rst_n),
    .clear(clear),
    .quiesce(quiesce),
    .m_tdata(m_tdata),
    .m_tkeep(m_tkeep),
    .m_tlast(m_tlast),
    .m_tid(m_tid),
    .m_tuser(m_tuser),
    .m_tvalid(m_tvalid),
    .m_tready(m_tready),
    .dec_valid(dec_valid),
    .dec_action(dec_action),
    .done_valid(msg_done_valid),
    .done_channel(msg_done_channel),
    .msg_idle(msg_idle),
    .msg_event(msg_event),
    .in_dropped(in_dropped),
    .ram_count({
      g_lane[5].u_lane.u_lbuf.ram_count_q,
      g_lane[4].u_lane.u_lbuf.ram_count_q,
      g_lane[3].u_lane.u_lbuf.ram_count_q,
      g_lane[2].u_lane.u_lbuf.ram_count_q,
      g_lane[1].u_lane.u_lbuf.ram_count_q,
      g_lane[0].u_lane.u_lbuf.ram_count_q
    }),
    .credit({
      g_lane[5].u_lane.u_lbuf.credit_q,
      g_lane[4].u_lane.u_lbuf.credit_q,
      g_lane[3].u_lane.u_lbuf.credit_q,
      g_lane[2].u_lane.u_lbuf.credit_q,
      g_lane[1].u_lane.u_lbuf.credit_q,
      g_lane[0].u_lane.u_lbuf.credit_q
    }),
    .ram_write({
      g_lane[5].u_lane.u_lbuf.to_ram,
      g_lane[4].u_lane.u_lbuf.to_ram,
      g_lane[3].u_lane.u_lbuf.to_ram,
      g_lane[2].u_lane.u_lbuf.to_ram,
      g_lane[1].u_lane.u_lbuf.to_ram,
      g_lane[0].u_lane.u_lbuf.to_ram
    }),
    .admit_valid(msg_admit_valid),
    .admit_divert(msg_admit_divert),
    .admit_follow(msg_admit_follow),
    .lane_quiet(lane_quiet)
);
