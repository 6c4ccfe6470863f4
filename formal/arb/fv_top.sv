// Formal harness of the arbiter with two lines, two channels and one-byte sequences.

module fv_top (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic quiesce,
    input logic [1:0] hdr_valid,
    input logic [2*3-1:0] hdr_kind,
    input logic [1:0] hdr_channel,
    input logic [1:0] hdr_session,
    input logic [2*8-1:0] hdr_seq,
    input logic [2*2-1:0] hdr_count,
    input logic [1:0] fc_valid,
    input logic [1:0] fc_bad,
    input logic [2*4-1:0] fc_tag,
    input logic [1:0] done_valid,
    input logic [1:0] done_channel,
    input logic rst_valid,
    input logic rst_channel,
    input logic [1:0] admit_valid,
    input logic [1:0] admit_divert,
    input logic [2*2-1:0] admit_index,
    input logic offer_go,
    input logic offer_release,
    input logic [1:0] offer_pick,
    input logic offer_channel,
    input logic [7:0] offer_end,
    input logic offer_start,
    input logic [1:0] busy,
    input logic lane5_admit,
    input logic lane5_done,
    input logic lane5_done_channel
);
  `include "hfh_defs.vh"

  logic [3:0] rx_hdr_valid;
  logic [4*3-1:0] rx_hdr_kind;
  logic [4*6-1:0] rx_hdr_channel;
  logic [4*80-1:0] rx_hdr_session;
  logic [4*64-1:0] rx_hdr_seq;
  logic [4*16-1:0] rx_hdr_count;
  logic [4*4-1:0] rx_hdr_tag;
  logic [3:0] rx_fc_valid;
  logic [3:0] rx_fc_bad;
  logic [4*4-1:0] rx_fc_tag;
  logic [5:0] msg_done_valid;
  logic [6*6-1:0] msg_done_channel;
  logic [3:0] next_tag[2];
  logic [1:0] open;
  logic [3:0] open_tag[2];
  logic [1:0] lane_count[2][2];
  logic [1:0] reported[2][2];  // packets of a lane and channel reported and not yet done
  logic [8*HFH_PROF_W-1:0] prof;
  logic [HFH_PROF_W-1:0] prof0;

  wire [3:0] arb_dec_valid;
  wire [4*2-1:0] arb_dec_action;
  wire [4*6-1:0] arb_dec_channel;
  wire [4*16-1:0] arb_dec_skip;
  wire [4*16-1:0] arb_dec_count;
  wire [3:0] arb_dec_epoch;
  wire arb_chan_clear_valid;
  wire [5:0] arb_chan_clear_channel;
  wire chan_rst_busy;
  logic [5:0] msg_admit_valid;
  logic [5:0] msg_admit_divert;
  logic [6*16-1:0] msg_admit_index;
  logic [6*6-1:0] msg_admit_channel;
  logic [5:0] msg_admit_follow;
  wire [4*64-1:0] arb_dec_seq;
  wire [4*3-1:0] arb_dec_flags;
  wire [4*10-1:0] arb_dec_handle;
  wire [4:0] arb_res_valid;
  wire [4:0] arb_res_bad;
  wire [5*10-1:0] arb_res_handle;
  wire hold_cand_ready;
  wire arb_grant_valid;
  wire [1:0] arb_grant_action;
  wire [9:0] arb_grant_handle;
  logic [4:0] hold_hdl_valid;
  logic [5*10-1:0] hold_hdl_handle;
  logic [1:0] hold_busy;
  logic offer_valid;
  logic offer_is_release;
  logic offer_chan;
  logic [2:0] offer_handle;
  logic [7:0] offer_seq;
  logic [1:0] offer_count;
  logic offer_good;
  logic offer_is_start;

  // LANE MODEL
  // Lanes 0 and 1 report their direct packets in order (at most four outstanding), divert
  // any of them at a free message index, and divert whole a packet whose channel they
  // marked with the same epoch, as the message unit does. A lane drops its mark of a
  // channel when it loads any decision of the channel with the other epoch, so each queued
  // packet keeps the channels and epochs of the other decisions that came after it.
  localparam int QUEUE = 4;
  logic [2:0] queue_count[2];
  logic [QUEUE-1:0] queue_channel[2];
  logic [QUEUE-1:0] queue_epoch[2];
  logic [1:0] queue_later[2][QUEUE][2];  // channels decided after it, by epoch
  logic [1:0] queue_skip[2][QUEUE];
  logic [1:0] queue_count_field[2][QUEUE];
  logic [1:0] mark[2];
  logic [1:0] mark_epoch[2];
  logic [1:0] lane_push;
  logic [1:0] lane_other;
  logic [1:0] head_follow;

  always_comb begin
    prof0 = '0;
    prof0[HFH_PF_SEQ_W+:4] = 4'd1;
    prof = {8{prof0}};
    rx_hdr_valid = {2'b00, hdr_valid};
    rx_fc_valid = {2'b00, fc_valid};
    rx_fc_bad = {2'b00, fc_bad};
    rx_hdr_kind = '0;
    rx_hdr_channel = '0;
    rx_hdr_session = '0;
    rx_hdr_seq = '0;
    rx_hdr_count = '0;
    rx_hdr_tag = '0;
    rx_fc_tag = '0;
    msg_done_valid = {lane5_done, 3'b0, done_valid};
    msg_done_channel = '0;
    msg_done_channel[5*6+:6] = {5'd0, lane5_done_channel};
    for (int l = 0; l < 2; l++) begin
      rx_hdr_kind[l*3+:3] = hdr_kind[l*3+:3];
      rx_hdr_channel[l*6+:6] = {5'd0, hdr_channel[l]};
      rx_hdr_session[l*80+:80] = {79'd0, hdr_session[l]};
      rx_hdr_seq[l*64+:64] = {56'd0, hdr_seq[l*8+:8]};
      rx_hdr_count[l*16+:16] = {14'd0, hdr_count[l*2+:2]};
      rx_hdr_tag[l*4+:4] = next_tag[l];
      rx_fc_tag[l*4+:4] = fc_tag[l*4+:4];
      msg_done_channel[l*6+:6] = {5'd0, done_channel[l]};
    end
  end

  hfh_arb #(
      .CHANNELS(2)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .quiesce(quiesce),
      .rx_hdr_valid(rx_hdr_valid),
      .rx_hdr_kind(rx_hdr_kind),
      .rx_hdr_channel(rx_hdr_channel),
      .rx_hdr_session(rx_hdr_session),
      .rx_hdr_seq(rx_hdr_seq),
      .rx_hdr_count(rx_hdr_count),
      .rx_hdr_plen('0),
      .rx_hdr_poff('0),
      .rx_hdr_time('0),
      .rx_hdr_tag(rx_hdr_tag),
      .rx_hdr_fec('0),
      .rx_fc_valid(rx_fc_valid),
      .rx_fc_bad(rx_fc_bad),
      .rx_fc_tag(rx_fc_tag),
      .chan_prof('0),
      .prof(prof),
      .arb_dec_valid(arb_dec_valid),
      .arb_dec_action(arb_dec_action),
      .arb_dec_channel(arb_dec_channel),
      .arb_dec_seq(arb_dec_seq),
      .arb_dec_skip(arb_dec_skip),
      .arb_dec_count(arb_dec_count),
      .arb_dec_plen(),
      .arb_dec_poff(),
      .arb_dec_moff(),
      .arb_dec_lenfmt(),
      .arb_dec_seqw(),
      .arb_dec_time(),
      .arb_dec_flags(arb_dec_flags),
      .arb_dec_epoch(arb_dec_epoch),
      .arb_chk_valid(),
      .arb_chk_bad(),
      .arb_chk_channel(),
      .arb_chk_first(),
      .arb_chk_end(),
      .arb_chk_time(),
      .msg_done_valid(msg_done_valid),
      .msg_done_channel(msg_done_channel),
      .chan_rst_valid(rst_valid),
      .chan_rst_channel({5'd0, rst_channel}),
      .chan_rst_busy(chan_rst_busy),
      .arb_chan_clear_valid(arb_chan_clear_valid),
      .arb_chan_clear_channel(arb_chan_clear_channel),
      .stat_channel('0),
      .stat_expect(),
      .stat_state(),
      .arb_event(),
      .req_chan_open('1),
      .rec_unsolicited(1'b0),
      .sess_rd_channel('0),
      .sess_rd_session(),
      .arb_fx_event(),
      .fix_hdr_valid(1'b0),
      .fix_hdr_ready(),
      .fix_hdr_kind('0),
      .fix_hdr_channel('0),
      .fix_hdr_session('0),
      .fix_hdr_seq('0),
      .fix_hdr_count('0),
      .fix_hdr_plen('0),
      .fix_hdr_time('0),
      .fix_dec_valid(),
      .fix_dec_action(),
      .fix_dec_handle(),
      .fix_dec_channel(),
      .fix_dec_seq(),
      .fix_dec_skip(),
      .fix_dec_count(),
      .fix_dec_plen(),
      .fix_dec_poff(),
      .fix_dec_moff(),
      .fix_dec_lenfmt(),
      .fix_dec_seqw(),
      .fix_dec_time(),
      .fix_dec_flags(),
      .fix_chk_valid(),
      .fix_chk_bad(),
      .fix_chk_channel(),
      .fix_chk_first(),
      .fix_chk_end(),
      .fix_chk_time(),
      .hold_hdl_valid(hold_hdl_valid),
      .hold_hdl_handle(hold_hdl_handle),
      .hold_cand_valid(offer_valid),
      .hold_cand_ready(hold_cand_ready),
      .hold_cand_release(offer_is_release),
      .hold_cand_channel({5'd0, offer_chan}),
      .hold_cand_handle({7'd0, offer_handle}),
      .hold_cand_seq({56'd0, offer_seq}),
      .hold_cand_count({14'd0, offer_count}),
      .hold_cand_index('0),
      .hold_cand_good(offer_good),
      .hold_cand_start(offer_is_start),
      .hold_cand_recovered(1'b0),
      .hold_exp_channel('0),
      .arb_exp_value(),
      .hold_chan_busy({62'd0, hold_busy}),
      .hold_shadow_lost_valid(1'b0),  // the harness keeps every shadow it takes
      .hold_shadow_lost_handle('0),
      .hold_shadow_lost_channel('0),
      .msg_admit_valid(msg_admit_valid),
      .msg_admit_divert(msg_admit_divert),
      .msg_admit_index(msg_admit_index),
      .msg_admit_channel(msg_admit_channel),
      .msg_admit_follow(msg_admit_follow),
      .arb_dec_handle(arb_dec_handle),
      .arb_dec_winner(),
      .fix_dec_winner(),
      .arb_res_valid(arb_res_valid),
      .arb_res_bad(arb_res_bad),
      .arb_res_handle(arb_res_handle),
      .arb_grant_valid(arb_grant_valid),
      .arb_grant_action(arb_grant_action),
      .arb_grant_handle(arb_grant_handle),
      .arb_grant_seq(),
      .arb_grant_skip(),
      .arb_grant_flags(),
      .arb_grant_winner(),
      .arb_wake()
  );

  // HOLD MODEL
  // Hold keeps up to two held or shadow packets of each line, offers any of them that is
  // not being decided, or a range release with any end, and gives a line a new handle
  // after each take, withholding one that a kept packet still has. Offers are granted on
  // lane 5, which reports and finishes them in order and never diverts. Diverted rests are
  // not offered.
  localparam int KEPT = 4;
  localparam logic [1:0] ACT_DISCARD = 2'd0;
  localparam logic [1:0] ACT_DIRECT = 2'd1;
  localparam logic [1:0] ACT_HOLD = 2'd2;
  localparam logic [1:0] ACT_SHADOW = 2'd3;
  logic [KEPT-1:0] kept_valid;
  logic [KEPT-1:0] kept_good;
  logic [KEPT-1:0] kept_new;
  logic [KEPT-1:0] kept_flight;  // offered, answer not yet back
  logic kept_channel[KEPT];
  logic [7:0] kept_seq[KEPT];
  logic [1:0] kept_count[KEPT];
  logic [2:0] kept_handle[KEPT];
  logic [1:0] kept_next;
  logic [1:0] handle_count[2];
  logic [1:0] xfer_q;
  logic [1:0] xfer_release_q;
  logic xfer_channel_q[2];
  logic offer_take;
  logic offer_issue;
  logic grant_direct;
  logic [2:0] lane5_count;
  logic lane5_channel[4];
  logic [1:0] lane5_packets[2];
  logic [1:0] lane5_reported[2];

  function automatic logic handle_in_use(logic [2:0] h);
    for (int k = 0; k < KEPT; k++) if (kept_valid[k] && kept_handle[k] == h) return 1'b1;
    return 1'b0;
  endfunction

  always_comb begin
    hold_hdl_valid = 5'b11100;
    hold_hdl_handle = '0;
    for (int l = 0; l < 2; l++) begin
      hold_hdl_handle[l*10+:10] = {7'd0, l[0], handle_count[l]};
      hold_hdl_valid[l] = !handle_in_use({l[0], handle_count[l]});
    end
    hold_busy = busy;
    for (int k = 0; k < KEPT; k++) begin
      if (kept_valid[k] && !kept_new[k]) hold_busy[kept_channel[k]] = 1'b1;
    end
    offer_take = offer_valid && hold_cand_ready;
    offer_issue = (!offer_valid || offer_take) && offer_go &&
        lane5_count + 3'(offer_valid) + 3'(xfer_q[0]) + 3'(xfer_q[1]) <= 3'd3 &&
        (offer_release || (kept_valid[offer_pick] && !kept_flight[offer_pick]));
    grant_direct = arb_grant_valid && arb_grant_action == ACT_DIRECT && !xfer_release_q[1];
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      kept_valid <= '0;
      kept_flight <= '0;
      kept_next <= '0;
      offer_valid <= 1'b0;
      xfer_q <= '0;
      for (int l = 0; l < 2; l++) handle_count[l] <= '0;
    end else begin
      xfer_q <= {xfer_q[0], offer_take};
      xfer_release_q <= {xfer_release_q[0], offer_is_release};
      xfer_channel_q[1] <= xfer_channel_q[0];
      xfer_channel_q[0] <= offer_chan;

      // Kept packets and their check results
      for (int l = 0; l < 2; l++) begin
        if (arb_dec_valid[l] && arb_dec_action[l*2+:2] != ACT_DISCARD)
          handle_count[l] <= handle_count[l] + 2'd1;
        for (int k = 2 * l; k < 2 * l + 2; k++) begin
          if (arb_res_valid[l] && kept_valid[k] && kept_handle[k] == arb_res_handle[l*10+:3]) begin
            if (arb_res_bad[l]) kept_valid[k] <= 1'b0;
            else kept_good[k] <= 1'b1;
          end
        end
        if (arb_dec_valid[l] && (arb_dec_action[l*2+:2] == ACT_HOLD ||
                                 arb_dec_action[l*2+:2] == ACT_SHADOW)) begin
          int k;
          k = !kept_valid[2*l] ? 2 * l : !kept_valid[2*l+1] ? 2 * l + 1 : 2 * l + kept_next[l];
          kept_valid[k] <= 1'b1;
          kept_good[k] <= 1'b0;
          kept_flight[k] <= 1'b0;
          kept_new[k] <= arb_dec_flags[l*3+1];
          kept_channel[k] <= arb_dec_channel[l*6];
          kept_seq[k] <= arb_dec_seq[l*64+:8];
          kept_count[k] <= arb_dec_count[l*16+:2];
          kept_handle[k] <= arb_dec_handle[l*10+:3];
          kept_next[l] <= ~kept_next[l];
        end
      end

      // Offers and answers
      if (arb_grant_valid && !xfer_release_q[1]) begin
        for (int k = 0; k < KEPT; k++) begin
          if (kept_valid[k] && kept_flight[k] && kept_handle[k] == arb_grant_handle[2:0]) begin
            kept_flight[k] <= 1'b0;
            if (arb_grant_action == ACT_DIRECT || arb_grant_action == ACT_DISCARD)
              kept_valid[k] <= 1'b0;
          end
        end
      end
      if (offer_issue) begin
        offer_valid <= 1'b1;
        offer_is_release <= offer_release;
        if (offer_release) begin
          offer_chan <= offer_channel;
          offer_handle <= '0;
          offer_seq <= offer_end;
          offer_count <= '0;
          offer_good <= 1'b1;
          offer_is_start <= 1'b0;
        end else begin
          offer_chan <= kept_channel[offer_pick];
          offer_handle <= kept_handle[offer_pick];
          offer_seq <= kept_seq[offer_pick];
          offer_count <= kept_count[offer_pick];
          offer_good <= kept_good[offer_pick];
          offer_is_start <= offer_start && kept_new[offer_pick] && kept_good[offer_pick];
          kept_flight[offer_pick] <= 1'b1;
        end
      end else if (offer_take) begin
        offer_valid <= 1'b0;
      end
    end
  end

  // Lane 5
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      lane5_count <= '0;
      for (int c = 0; c < 2; c++) begin
        lane5_packets[c]  <= '0;
        lane5_reported[c] <= '0;
      end
    end else begin
      logic [2:0] count;
      count = lane5_count;
      if (lane5_admit) begin
        for (int k = 0; k < 3; k++) lane5_channel[k] <= lane5_channel[k+1];
        count = count - 3'd1;
      end
      if (grant_direct) begin
        lane5_channel[count[1:0]] <= xfer_channel_q[1];
        count = count + 3'd1;
      end
      lane5_count <= count;
      for (int c = 0; c < 2; c++) begin
        lane5_packets[c] <= lane5_packets[c] + 2'(grant_direct && xfer_channel_q[1] == c) -
            2'(lane5_done && lane5_done_channel == c);
        lane5_reported[c] <= lane5_reported[c] + 2'(lane5_admit && lane5_channel[0] == c) -
            2'(lane5_done && lane5_done_channel == c);
      end
    end
  end

  always_comb begin
    msg_admit_valid = '0;
    msg_admit_divert = '0;
    msg_admit_index = '0;
    msg_admit_channel = '0;
    msg_admit_follow = '0;
    for (int l = 0; l < 2; l++) begin
      lane_push[l] = arb_dec_valid[l] && arb_dec_action[l*2+:2] == 2'd1;
      lane_other[l] = arb_dec_valid[l] && arb_dec_action[l*2+:2] != 2'd1;
      head_follow[l] = mark[l][queue_channel[l][0]] &&
          mark_epoch[l][queue_channel[l][0]] == queue_epoch[l][0];
      msg_admit_valid[l] = admit_valid[l];
      msg_admit_divert[l] = admit_divert[l] || head_follow[l];
      msg_admit_follow[l] = head_follow[l];
      msg_admit_index[l*16+:16] = {14'd0, head_follow[l] ? queue_skip[l][0] : admit_index[l*2+:2]};
      msg_admit_channel[l*6+:6] = {5'd0, queue_channel[l][0]};
    end
    msg_admit_valid[5] = lane5_admit;
    msg_admit_channel[5*6+:6] = {5'd0, lane5_channel[0]};
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      for (int l = 0; l < 2; l++) begin
        queue_count[l] <= '0;
        mark[l] <= '0;
        mark_epoch[l] <= '0;
      end
    end else begin
      for (int l = 0; l < 2; l++) begin
        logic [2:0] count;
        logic [1:0] marked;
        logic [1:0] marked_epoch;
        count = queue_count[l];
        marked = mark[l];
        marked_epoch = mark_epoch[l];
        if (admit_valid[l]) begin
          if (msg_admit_divert[l] && !head_follow[l]) begin
            marked[queue_channel[l][0]] = 1'b1;
            marked_epoch[queue_channel[l][0]] = queue_epoch[l][0];
          end else if (!msg_admit_divert[l] &&
                       mark_epoch[l][queue_channel[l][0]] != queue_epoch[l][0]) begin
            marked[queue_channel[l][0]] = 1'b0;
          end
          marked = marked & ~(queue_later[l][0][0] & marked_epoch |
                              queue_later[l][0][1] & ~marked_epoch);
          for (int k = 0; k < QUEUE - 1; k++) begin
            queue_channel[l][k] <= queue_channel[l][k+1];
            queue_epoch[l][k] <= queue_epoch[l][k+1];
            queue_later[l][k] <= queue_later[l][k+1];
            queue_skip[l][k] <= queue_skip[l][k+1];
            queue_count_field[l][k] <= queue_count_field[l][k+1];
          end
          count = count - 3'd1;
        end
        if (lane_push[l]) begin
          queue_channel[l][count[1:0]] <= arb_dec_channel[l*6];
          queue_epoch[l][count[1:0]] <= arb_dec_epoch[l];
          queue_later[l][count[1:0]] <= '{default: '0};
          queue_skip[l][count[1:0]] <= arb_dec_skip[l*16+:2];
          queue_count_field[l][count[1:0]] <= arb_dec_count[l*16+:2];
          count = count + 3'd1;
        end else if (lane_other[l] && count == 3'd0) begin
          if (marked_epoch[arb_dec_channel[l*6]] != arb_dec_epoch[l])
            marked[arb_dec_channel[l*6]] = 1'b0;
        end else if (lane_other[l]) begin
          queue_later[l][count[1:0]-2'd1][arb_dec_epoch[l]][arb_dec_channel[l*6]] <= 1'b1;
        end
        if (arb_chan_clear_valid) marked[arb_chan_clear_channel[0]] = 1'b0;
        queue_count[l] <= count;
        mark[l] <= marked;
        mark_epoch[l] <= marked_epoch;
      end
    end
  end

  logic seen_a_direct;
  always_ff @(posedge clk) begin
    if (!rst_n) seen_a_direct <= 1'b0;
    else if (arb_dec_valid[0] && arb_dec_action[1:0] == 2'd1) seen_a_direct <= 1'b1;
  end

  // ENVIRONMENT
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      open <= '0;
      for (int l = 0; l < 2; l++) begin
        next_tag[l] <= '0;
        for (int c = 0; c < 2; c++) begin
          lane_count[l][c] <= '0;
          reported[l][c] <= '0;
        end
      end
    end else begin
      for (int l = 0; l < 2; l++) begin
        if (hdr_valid[l]) next_tag[l] <= next_tag[l] + 4'd1;
        if (hdr_valid[l] && !(fc_valid[l] && fc_tag[l*4+:4] == next_tag[l])) begin
          open[l] <= 1'b1;
          open_tag[l] <= next_tag[l];
        end else if (fc_valid[l]) begin
          open[l] <= 1'b0;
        end
        for (int c = 0; c < 2; c++) begin
          lane_count[l][c] <= lane_count[l][c] +
              2'(arb_dec_valid[l] && arb_dec_action[l*2+:2] == 2'd1 && arb_dec_channel[l*6+:6] == c) -
              2'(done_valid[l] && done_channel[l] == c);
          reported[l][c] <= reported[l][c] + 2'(admit_valid[l] && queue_channel[l][0] == c) -
              2'(done_valid[l] && done_channel[l] == c);
        end
      end
    end
  end

  logic init = 1'b1;
  always_ff @(posedge clk) init <= 1'b0;

  always_comb assume (rst_n == !init);
  always @(posedge clk) begin
    for (int l = 0; l < 2; l++) begin
      assume (hdr_kind[l*3+:3] <= 3'd2);
      assume (hdr_kind[l*3+:3] != 3'd0 || hdr_count[l*2+:2] != 2'd0);
      // a header only after the line's previous check, a check only for the open packet
      assume (!hdr_valid[l] || !open[l] || (fc_valid[l] && fc_tag[l*4+:4] == open_tag[l]));
      assume (!fc_valid[l] || (open[l] && fc_tag[l*4+:4] == open_tag[l]) ||
              (!open[l] && hdr_valid[l] && fc_tag[l*4+:4] == next_tag[l]));
      assume (!done_valid[l] || lane_count[l][done_channel[l]] != 2'd0);
      // The message unit reports a packet's admission no later than its msg_done. A done
      // before the report would free the channel for another lane while the report can
      // still move E back, which the arbiter does not handle.
      assume (!done_valid[l] || reported[l][done_channel[l]] != 2'd0 ||
              (admit_valid[l] && queue_channel[l][0] == done_channel[l]));
      assume (lane_count[l][0] != 2'd3 && lane_count[l][1] != 2'd3);
    end
    assume (!rst_valid || !chan_rst_busy);
    assume (!lane5_admit || lane5_count != 3'd0);
    assume (!lane5_done || lane5_packets[lane5_done_channel] != 2'd0);
    assume (!lane5_done || lane5_reported[lane5_done_channel] != 2'd0 ||
            (lane5_admit && lane5_channel[0] == lane5_done_channel));
    for (int l = 0; l < 2; l++) begin
      // a report only for a queued packet, a diverted one at a message it was to deliver
      assume (!admit_valid[l] || queue_count[l] != 3'd0);
      assume (!admit_valid[l] || !admit_divert[l] ||
              (admit_index[l*2+:2] >= queue_skip[l][0] &&
               admit_index[l*2+:2] < queue_count_field[l][0]));
      assume (queue_count[l] < 3'(QUEUE) || !lane_push[l] || admit_valid[l]);
    end
`ifdef VACUITY
    // B gets a direct packet of a channel after A had one: must be reachable
    assert (!(arb_dec_valid[1] && arb_dec_action[3:2] == 2'd1 && seen_a_direct));
`endif

  end
endmodule
