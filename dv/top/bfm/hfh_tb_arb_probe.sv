`timescale 1ps / 1ps

module hfh_tb_arb_probe (
    input logic         clk,
    input logic         rst_n,
    input logic [  3:0] arb_dec_valid,
    input logic [  7:0] arb_dec_action,
    input logic [ 23:0] arb_dec_channel,
    input logic [255:0] arb_dec_seq,
    input logic [ 63:0] arb_dec_skip,
    input logic [ 39:0] arb_dec_handle,
    input logic         fix_dec_valid,
    input logic [  1:0] fix_dec_action,
    input logic [  5:0] fix_dec_channel,
    input logic [ 63:0] fix_dec_seq,
    input logic [ 15:0] fix_dec_skip,
    input logic [  9:0] fix_dec_handle,
    input logic [  4:0] hold_hdl_valid,
    input logic [  5:0] msg_admit_valid,
    input logic [  5:0] msg_admit_divert,
    input logic [ 95:0] msg_admit_index,
    input logic [ 35:0] msg_admit_channel,
    input logic         hold_cand_valid,
    input logic         hold_cand_ready,
    input logic         hold_cand_release,
    input logic [  5:0] hold_cand_channel,
    input logic         hold_cand_start,
    input logic [ 63:0] hold_cand_seq,
    input logic         arb_grant_valid,
    input logic [  1:0] arb_grant_action,
    input logic [  2:0] arb_grant_flags
);

  localparam logic [1:0] ActDiscard = 2'd0;

  int fd;
  logic [4:0] hdl_seen;  // ready handles as last logged

  initial begin
    #1;
    fd = $fopen({tb_top.dir, "/arb_probe.txt"}, "w");
    if (fd == 0) tb_top.fail("cannot open arb_probe.txt");
  end

  // DECISIONS AND REPORTS
  // Lines: D lane channel action seq skip handle (lane 4 for rebuilt packets), A lane
  // channel divert index, C channel release start seq (an offer taken), G action flags
  // (its grant), H mask (ready handles per source, when it changes).
  always @(posedge clk) begin
    if (!rst_n) begin
      hdl_seen <= 5'h1f;
    end else if (fd != 0) begin
      if (hold_hdl_valid !== hdl_seen) begin
        $fdisplay(fd, "%0d H %h", tb_top.cycle, hold_hdl_valid);
        hdl_seen <= hold_hdl_valid;
      end
      if (fix_dec_valid && fix_dec_action != ActDiscard) begin
        $fdisplay(fd, "%0d D 4 %0d %0d %h %0d %0d", tb_top.cycle, fix_dec_channel,
                  fix_dec_action, fix_dec_seq, fix_dec_skip, fix_dec_handle);
      end
      for (int lane = 0; lane < 4; lane++) begin
        if (arb_dec_valid[lane] && arb_dec_action[lane*2+:2] != ActDiscard) begin
          $fdisplay(fd, "%0d D %0d %0d %0d %h %0d %0d", tb_top.cycle, lane,
                    arb_dec_channel[lane*6+:6], arb_dec_action[lane*2+:2],
                    arb_dec_seq[lane*64+:64], arb_dec_skip[lane*16+:16],
                    arb_dec_handle[lane*10+:10]);
        end
      end
      for (int lane = 0; lane < 6; lane++) begin
        if (msg_admit_valid[lane]) begin
          $fdisplay(fd, "%0d A %0d %0d %0d %0d", tb_top.cycle, lane,
                    msg_admit_channel[lane*6+:6], msg_admit_divert[lane],
                    msg_admit_index[lane*16+:16]);
        end
      end
      if (hold_cand_valid && hold_cand_ready) begin
        $fdisplay(fd, "%0d C %0d %0d %0d %h", tb_top.cycle, hold_cand_channel,
                  hold_cand_release, hold_cand_start, hold_cand_seq);
      end
      if (arb_grant_valid) begin
        $fdisplay(fd, "%0d G %0d %0d", tb_top.cycle, arb_grant_action, arb_grant_flags);
      end
    end
  end

endmodule

bind hfh_arb hfh_tb_arb_probe u_tb_arb_probe (
    .clk              (clk),
    .rst_n            (rst_n),
    .arb_dec_valid    (arb_dec_valid),
    .arb_dec_action   (arb_dec_action),
    .arb_dec_channel  (arb_dec_channel),
    .arb_dec_seq      (arb_dec_seq),
    .arb_dec_skip     (arb_dec_skip),
    .arb_dec_handle   (arb_dec_handle),
    .fix_dec_valid    (fix_dec_valid),
    .fix_dec_action   (fix_dec_action),
    .fix_dec_channel  (fix_dec_channel),
    .fix_dec_seq      (fix_dec_seq),
    .fix_dec_skip     (fix_dec_skip),
    .fix_dec_handle   (fix_dec_handle),
    .hold_hdl_valid   (hold_hdl_valid),
    .msg_admit_valid  (msg_admit_valid),
    .msg_admit_divert (msg_admit_divert),
    .msg_admit_index  (msg_admit_index),
    .msg_admit_channel(msg_admit_channel),
    .hold_cand_valid  (hold_cand_valid),
    .hold_cand_ready  (hold_cand_ready),
    .hold_cand_release(hold_cand_release),
    .hold_cand_channel(hold_cand_channel),
    .hold_cand_start  (hold_cand_start),
    .hold_cand_seq    (hold_cand_seq),
    .arb_grant_valid  (arb_grant_valid),
    .arb_grant_action (arb_grant_action),
    .arb_grant_flags  (arb_grant_flags)
);
