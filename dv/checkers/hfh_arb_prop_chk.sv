module hfh_arb_prop_chk #(
    parameter int CHANNELS = 64
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic [3:0] rx_hdr_valid,
    input logic [4*3-1:0] rx_hdr_kind,
    input logic [4*16-1:0] rx_hdr_count,
    input logic [4*4-1:0] rx_hdr_tag,
    input logic [3:0] rx_fc_valid,
    input logic [4*4-1:0] rx_fc_tag,
    input logic [5:0] msg_done_valid,
    input logic [6*6-1:0] msg_done_channel,
    input logic chan_rst_valid,
    input logic chan_rst_busy,
    input logic arb_chan_clear_valid,
    input logic [5:0] arb_chan_clear_channel,
    input logic [3:0] arb_dec_valid,
    input logic [4*2-1:0] arb_dec_action,
    input logic [4*6-1:0] arb_dec_channel,
    input logic [4*64-1:0] arb_dec_seq,
    input logic [4*16-1:0] arb_dec_skip,
    input logic [4*16-1:0] arb_dec_count,
    input logic [4*4-1:0] arb_dec_seqw,
    input logic [4*3-1:0] arb_dec_flags,
    input logic [3:0] arb_dec_epoch,
    input logic [4*10-1:0] arb_dec_handle,
    input logic [4*10-1:0] arb_dec_winner,
    input logic [3:0] arb_chk_valid,
    input logic [3:0] arb_chk_bad,
    input logic [4:0] arb_res_valid,
    input logic [4:0] arb_res_bad,
    input logic [5*10-1:0] arb_res_handle,
    input logic hold_cand_valid,
    input logic hold_cand_ready,
    input logic hold_cand_release,
    input logic [9:0] hold_cand_handle,
    input logic [5:0] hold_cand_channel,
    input logic hold_cand_start,
    input logic arb_grant_valid,
    input logic [1:0] arb_grant_action,
    input logic [9:0] arb_grant_handle,
    input logic [2:0] arb_grant_flags,
    input logic [9:0] arb_grant_winner,
    input logic [5:0] msg_admit_valid,
    input logic [5:0] msg_admit_divert,
    input logic [6*16-1:0] msg_admit_index,
    input logic [6*6-1:0] msg_admit_channel,
    input logic [5:0] msg_admit_follow,
    input logic [4*64-1:0] dec_cancel_first,
    input logic divert_apply,
    input logic [3:0] divert_busy,
    input logic stage1_cand,
    input logic stage1_cand_release,
    input logic [3:0] first_held
);

  localparam int LINES = 4;
  localparam int LANES = 6;
  localparam logic [1:0] ACT_DISCARD = 2'd0;
  localparam logic [1:0] ACT_DIRECT = 2'd1;
  localparam logic [1:0] ACT_HOLD = 2'd2;
  localparam logic [1:0] ACT_SHADOW = 2'd3;
`ifdef FORMAL
  localparam int QUEUE = 4;
`else
  localparam int QUEUE = 16;
`endif
  localparam int QUEUE_W = $clog2(QUEUE + 1);

  // LINE PACKETS
  // The receiver sends a line's frame check before or with the line's next header, and
  // only for the packet whose header it sent last.
  logic [LINES-1:0] line_open;
  logic [LINES-1:0][3:0] line_tag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_open <= '0;
    end else if (clear) begin
      line_open <= '0;
    end else begin
      for (int l = 0; l < LINES; l++) begin
        if (rx_hdr_valid[l] && !(rx_fc_valid[l] && rx_fc_tag[l*4+:4] == rx_hdr_tag[l*4+:4])) begin
          line_open[l] <= 1'b1;
        end else if (rx_fc_valid[l]) begin
          line_open[l] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < LINES; l++) if (rx_hdr_valid[l]) line_tag[l] <= rx_hdr_tag[l*4+:4];
  end

  generate
    for (genvar l = 0; l < LINES; l++) begin : g_line
      // A data packet has messages.
      a_env_data_count :
      assert property (@(posedge clk) disable iff (!rst_n || clear)
          !rx_hdr_valid[l] || rx_hdr_kind[l*3+:3] != 3'd0 || rx_hdr_count[l*16+:16] != 16'd0);

`ifdef FORMAL
      // The unit tests break this order on purpose (the arbiter drops such a header as
      // HOLD_DROP), so these two run in the formal harness only.
      a_env_header_after_check :
      assert property (@(posedge clk) disable iff (!rst_n || clear)
          !rx_hdr_valid[l] || !line_open[l] ||
          (rx_fc_valid[l] && rx_fc_tag[l*4+:4] == line_tag[l]));

      a_env_check_open :
      assert property (@(posedge clk) disable iff (!rst_n || clear)
          !rx_fc_valid[l] || (line_open[l] && rx_fc_tag[l*4+:4] == line_tag[l]) ||
          (!line_open[l] && rx_hdr_valid[l] && rx_fc_tag[l*4+:4] == rx_hdr_tag[l*4+:4]));
`endif
    end
  endgenerate

  // ADMISSION REPORTS
  // Every direct packet of a line lane is queued here with its skip, count and epoch, and
  // the lane's report takes the oldest. A lane marks a channel at a leading diversion and
  // follows every later packet of the channel with the marked epoch. It drops the mark
  // when it loads any decision of the channel with the other epoch, whatever its action,
  // so the epochs of the decisions that are not direct are kept with the packet queued
  // before them and applied after its report.
  logic [QUEUE_W-1:0] queue_count[LINES];
  logic [QUEUE_W-1:0] queue_next[LINES];
  logic [15:0] queue_skip[LINES][QUEUE];
  logic [15:0] queue_size[LINES][QUEUE];
  logic queue_epoch[LINES][QUEUE];
  logic [CHANNELS-1:0] queue_later[LINES][QUEUE][2];  // channels decided after it, by epoch
  logic [CHANNELS-1:0] mark[LINES];
  logic [CHANNELS-1:0] mark_epoch[LINES];
  logic [CHANNELS-1:0] mark_next[LINES];
  logic [CHANNELS-1:0] mark_epoch_next[LINES];
  logic [LINES-1:0] head_follow;
  logic [LINES-1:0][15:0] head_skip;
  logic [LINES-1:0][15:0] head_size;
  logic [LINES-1:0] queue_empty;
  logic [LINES-1:0] queue_pop;
  logic [LINES-1:0] queue_push;
  logic [LINES-1:0] queue_other;
  logic [5:0] head_channel[LINES];
  logic [5:0] dec_channel[LINES];

  always_comb begin
    for (int l = 0; l < LINES; l++) begin
      head_channel[l] = msg_admit_channel[l*6+:6];
      dec_channel[l] = arb_dec_channel[l*6+:6];
      head_skip[l] = queue_skip[l][0];
      head_size[l] = queue_size[l][0];
      queue_empty[l] = queue_count[l] == '0;
      head_follow[l] = mark[l][head_channel[l]] &&
          mark_epoch[l][head_channel[l]] == queue_epoch[l][0];
      queue_pop[l] = msg_admit_valid[l] && !queue_empty[l];
      queue_next[l] = queue_count[l] - QUEUE_W'(queue_pop[l]);
      queue_push[l] = arb_dec_valid[l] && arb_dec_action[l*2+:2] == ACT_DIRECT &&
          queue_next[l] < QUEUE;
      queue_other[l] = arb_dec_valid[l] && arb_dec_action[l*2+:2] != ACT_DIRECT;

      // Reported packet
      mark_next[l] = mark[l];
      mark_epoch_next[l] = mark_epoch[l];
      if (queue_pop[l]) begin
        if (msg_admit_divert[l] && !msg_admit_follow[l]) begin
          mark_next[l][head_channel[l]] = 1'b1;
          mark_epoch_next[l][head_channel[l]] = queue_epoch[l][0];
        end else if (!msg_admit_divert[l] &&
                     mark_epoch[l][head_channel[l]] != queue_epoch[l][0]) begin
          mark_next[l][head_channel[l]] = 1'b0;
        end
        mark_next[l] = mark_next[l] & ~(queue_later[l][0][0] & mark_epoch_next[l] |
                                        queue_later[l][0][1] & ~mark_epoch_next[l]);
      end

      // Decision behind no queued packet
      if (queue_other[l] && queue_next[l] == '0 &&
          mark_epoch_next[l][dec_channel[l]] != arb_dec_epoch[l]) begin
        mark_next[l][dec_channel[l]] = 1'b0;
      end

      if (arb_chan_clear_valid) mark_next[l][arb_chan_clear_channel] = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int l = 0; l < LINES; l++) begin
        queue_count[l] <= '0;
        mark[l] <= '0;
        mark_epoch[l] <= '0;
      end
    end else if (clear) begin
      for (int l = 0; l < LINES; l++) begin
        queue_count[l] <= '0;
        mark[l] <= '0;
        mark_epoch[l] <= '0;
      end
    end else begin
      for (int l = 0; l < LINES; l++) begin
        queue_count[l] <= queue_next[l] + QUEUE_W'(queue_push[l]);
        mark[l] <= mark_next[l];
        mark_epoch[l] <= mark_epoch_next[l];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < LINES; l++) begin
      if (queue_pop[l]) begin
        for (int k = 0; k < QUEUE - 1; k++) begin
          queue_skip[l][k]  <= queue_skip[l][k+1];
          queue_size[l][k]  <= queue_size[l][k+1];
          queue_epoch[l][k] <= queue_epoch[l][k+1];
          queue_later[l][k] <= queue_later[l][k+1];
        end
      end
      if (queue_push[l]) begin
        queue_skip[l][queue_next[l]]  <= arb_dec_skip[l*16+:16];
        queue_size[l][queue_next[l]]  <= arb_dec_count[l*16+:16];
        queue_epoch[l][queue_next[l]] <= arb_dec_epoch[l];
        queue_later[l][queue_next[l]] <= '{default: '0};
      end
      if (queue_other[l] && queue_next[l] != '0) begin
        queue_later[l][queue_next[l]-1][arb_dec_epoch[l]][dec_channel[l]] <= 1'b1;
      end
    end
  end

  generate
    for (genvar l = 0; l < LINES; l++) begin : g_report
      // A lane diverts at a message it was to deliver, and a follow at the packet's skip.
      a_env_divert_index :
      assert property (@(posedge clk) disable iff (!rst_n || clear)
          !msg_admit_valid[l] || !msg_admit_divert[l] || queue_empty[l] ||
          (msg_admit_index[l*16+:16] >= head_skip[l] &&
           msg_admit_index[l*16+:16] < head_size[l] &&
           (!msg_admit_follow[l] || msg_admit_index[l*16+:16] == head_skip[l])));

      a_env_follow_mark :
      assert property (@(posedge clk) disable iff (!rst_n || clear)
          !msg_admit_valid[l] || queue_empty[l] || msg_admit_follow[l] == head_follow[l]);
    end
  endgenerate

  // Every msg_done of a lane comes with or after the admission report of its packet.
  logic [7:0] reported[LANES][CHANNELS];
  logic [LANES-1:0] done_reported;

  always_comb begin
    for (int m = 0; m < LANES; m++) begin
      done_reported[m] = reported[m][msg_done_channel[m*6+:6]] != 8'd0 ||
          (msg_admit_valid[m] && msg_admit_channel[m*6+:6] == msg_done_channel[m*6+:6]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int m = 0; m < LANES; m++) for (int c = 0; c < CHANNELS; c++) reported[m][c] <= '0;
    end else if (clear) begin
      for (int m = 0; m < LANES; m++) for (int c = 0; c < CHANNELS; c++) reported[m][c] <= '0;
    end else begin
      for (int m = 0; m < LANES; m++) begin
        for (int c = 0; c < CHANNELS; c++) begin
          reported[m][c] <= reported[m][c] +
              8'(msg_admit_valid[m] && msg_admit_channel[m*6+:6] == c) -
              8'(msg_done_valid[m] && msg_done_channel[m*6+:6] == c);
        end
      end
    end
  end

  generate
    for (genvar m = 0; m < LANES; m++) begin : g_done
      a_env_done_after_report :
      assert property (@(posedge clk) disable iff (!rst_n || clear)
          !msg_done_valid[m] || done_reported[m]);
    end
  endgenerate

  // Hold offers a packet again only after the answer to its last offer.
  logic [1:0] offer_q;
  logic [9:0] offer_handle_q[2];
  logic [1:0] offer_again;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) offer_q <= '0;
    else if (clear) offer_q <= '0;
    else offer_q <= {offer_q[0], hold_cand_valid && hold_cand_ready && !hold_cand_release};
  end

  always_ff @(posedge clk) begin
    offer_handle_q[1] <= offer_handle_q[0];
    offer_handle_q[0] <= hold_cand_handle;
  end

  always_comb begin
    for (int k = 0; k < 2; k++)
    offer_again[k] = offer_q[k] && offer_handle_q[k] == hold_cand_handle;
  end

  a_env_offer_once :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      !(hold_cand_valid && hold_cand_ready && !hold_cand_release && |offer_again));

  // A channel reset is requested only while none runs.
  a_env_reset_idle :
  assert property (@(posedge clk) disable iff (!rst_n || clear) !chan_rst_valid || !chan_rst_busy);

  // CORNER CASES
  // Pending winners of the line lanes, their shadows and partial skips.
  logic [LINES-1:0] winner_open;
  logic [LINES-1:0] winner_skip;
  logic [LINES-1:0] winner_shadow;
  logic [9:0] winner_handle[LINES];
  logic [9:0] shadow_handle[LINES];
  logic [LINES-1:0] beyond_open;  // held packet beyond E, check open
  logic [LINES-1:0] new_open;  // held packet of a new session, check open
  logic [63:0] expect_q[LINES];
  logic [1:0] cand_start_q;
  logic [1:0] cand_release_q;
  logic [LINES-1:0] shadow_winner_bad;
  logic [LINES-1:0] winner_first;  // a first packet after a reset
  logic [5:0] winner_channel[LINES];
  logic [CHANNELS-1:0] promote_open;  // first packet failed with a shadow held
  logic [CHANNELS-1:0] promote_failed;  // its last shadow failed since
  logic [9:0] promote_handle[CHANNELS];
  logic [5:0] cand_channel_q[2];
  logic grant_offer;
  logic grant_promote;
  logic grant_release;

  function automatic logic seq_beyond(logic [63:0] s, logic [63:0] e, logic [3:0] w);
    logic [63:0] d;
    logic [ 6:0] shift;
    shift = (w >= 4'd1 && w <= 4'd8) ? 7'd64 - {w[3:0], 3'd0} : 7'd0;
    d = (s - e) << shift;
    return !d[63] && d != 64'd0;
  endfunction

  function automatic logic shadow_of(int l);
    for (int m = 0; m < LINES; m++) begin
      if (arb_dec_valid[m] && arb_dec_action[m*2+:2] == ACT_SHADOW &&
          arb_dec_winner[m*10+:10] == winner_handle[l])
        return 1'b1;
    end
    return arb_grant_valid && arb_grant_action == ACT_SHADOW &&
        arb_grant_winner == winner_handle[l];
  endfunction

  function automatic logic shadow_dropped(int l);
    for (int g = 0; g < LINES + 1; g++) begin
      if (arb_res_valid[g] && arb_res_bad[g] && arb_res_handle[g*10+:10] == shadow_handle[l])
        return 1'b1;
    end
    return 1'b0;
  endfunction

  assign grant_offer = arb_grant_valid && arb_grant_action == ACT_DIRECT && !cand_release_q[1];
  function automatic logic shadow_dropped_by(logic [9:0] handle);
    for (int g = 0; g < LINES + 1; g++) begin
      if (arb_res_valid[g] && arb_res_bad[g] && arb_res_handle[g*10+:10] == handle) return 1'b1;
    end
    return 1'b0;
  endfunction

  assign grant_release = arb_grant_valid && arb_grant_action == ACT_DIRECT && cand_release_q[1];
  assign grant_promote = grant_offer && arb_grant_flags[1] && !cand_start_q[1];

  always_ff @(posedge clk) begin
    for (int l = 0; l < LINES; l++) expect_q[l] <= dec_cancel_first[l*64+:64];
    cand_start_q <= {cand_start_q[0], hold_cand_start};
    cand_release_q <= {cand_release_q[0], hold_cand_release};
    cand_channel_q[1] <= cand_channel_q[0];
    cand_channel_q[0] <= hold_cand_channel;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      winner_open <= '0;
      winner_shadow <= '0;
      beyond_open <= '0;
      new_open <= '0;
      promote_open <= '0;
      promote_failed <= '0;
    end else if (clear) begin
      winner_open <= '0;
      winner_shadow <= '0;
      beyond_open <= '0;
      new_open <= '0;
      promote_open <= '0;
      promote_failed <= '0;
    end else begin
      for (int l = 0; l < LINES; l++) begin
        if (arb_chk_valid[l]) begin
          winner_open[l]   <= 1'b0;
          winner_shadow[l] <= 1'b0;
        end else if (winner_open[l] && shadow_of(l)) begin
          winner_shadow[l] <= 1'b1;
        end else if (winner_shadow[l] && shadow_dropped(l)) begin
          winner_shadow[l] <= 1'b0;
        end
        if (arb_dec_valid[l] && arb_dec_action[l*2+:2] == ACT_DIRECT) begin
          winner_open[l]   <= 1'b1;
          winner_shadow[l] <= 1'b0;
        end
        if (arb_res_valid[l]) begin
          beyond_open[l] <= 1'b0;
          new_open[l] <= 1'b0;
        end
        if (arb_dec_valid[l] && arb_dec_action[l*2+:2] == ACT_HOLD) begin
          beyond_open[l] <= !arb_dec_flags[l*3+1] && seq_beyond(
              arb_dec_seq[l*64+:64], expect_q[l], arb_dec_seqw[l*4+:4]
          );
          new_open[l] <= arb_dec_flags[l*3+1];
        end
      end
      for (int c = 0; c < CHANNELS; c++) begin
        for (int l = 0; l < LINES; l++) begin
          if (shadow_winner_bad[l] && winner_first[l] && winner_channel[l] == c) begin
            promote_open[c]   <= 1'b1;
            promote_failed[c] <= 1'b0;
          end
        end
        if (promote_open[c] && shadow_dropped_by(promote_handle[c])) promote_failed[c] <= 1'b1;
        if ((grant_promote && cand_channel_q[1] == c) ||
            (arb_chan_clear_valid && arb_chan_clear_channel == c)) begin
          promote_open[c]   <= 1'b0;
          promote_failed[c] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < LINES; l++) begin
      if (winner_open[l] && !arb_chk_valid[l]) begin
        for (int m = 0; m < LINES; m++) begin
          if (arb_dec_valid[m] && arb_dec_action[m*2+:2] == ACT_SHADOW &&
              arb_dec_winner[m*10+:10] == winner_handle[l])
            shadow_handle[l] <= arb_dec_handle[m*10+:10];
        end
        if (arb_grant_valid && arb_grant_action == ACT_SHADOW &&
            arb_grant_winner == winner_handle[l])
          shadow_handle[l] <= arb_grant_handle;
      end
      if (arb_dec_valid[l] && arb_dec_action[l*2+:2] == ACT_DIRECT) begin
        winner_skip[l]    <= arb_dec_skip[l*16+:16] != 16'd0;
        winner_handle[l]  <= arb_dec_handle[l*10+:10];
        winner_first[l]   <= arb_dec_flags[l*3+1];
        winner_channel[l] <= arb_dec_channel[l*6+:6];
      end
    end
    for (int l = 0; l < LINES; l++) begin
      if (shadow_winner_bad[l] && winner_first[l])
        promote_handle[winner_channel[l]] <= shadow_handle[l];
    end
  end

  logic [LINES-1:0] partial_cancel;
  logic [LINES-1:0] range_real;
  logic [LINES-1:0] session_commit;
  logic [LANES-1:0] follow;
  logic [LINES-1:0] shadow;
  logic [LINES-1:0] beat_held;
  logic promote_next;

  always_comb begin
    for (int l = 0; l < LINES; l++) begin
      shadow_winner_bad[l] = arb_chk_valid[l] && arb_chk_bad[l] && winner_shadow[l];
      partial_cancel[l] = arb_chk_valid[l] && arb_chk_bad[l] && winner_open[l] && winner_skip[l];
      range_real[l] = arb_res_valid[l] && !arb_res_bad[l] && beyond_open[l];
      session_commit[l] = arb_res_valid[l] && !arb_res_bad[l] && new_open[l];
      shadow[l] = arb_dec_valid[l] && arb_dec_action[l*2+:2] == ACT_SHADOW;
      beat_held[l] = arb_dec_valid[l] && arb_dec_action[l*2+:2] == ACT_HOLD &&
          arb_dec_count[l*16+:16] == 16'd0;
    end
    for (int m = 0; m < LANES; m++) follow[m] = msg_admit_valid[m] && msg_admit_follow[m];
    promote_next = grant_promote && promote_open[cand_channel_q[1]] &&
        promote_failed[cand_channel_q[1]];
  end

  // A reach run of the formal harness checks every cover as an assertion of its negation,
  // so the step at which each is first reached comes from one bounded run.
`ifdef HFH_COVER_AS_ASSERT
  `define HFH_ARB_COVER(name, expr) \
  name : assert property (@(posedge clk) disable iff (!rst_n || clear) !(expr));
`else
  `define HFH_ARB_COVER(name, expr) \
  name : cover property (@(posedge clk) disable iff (!rst_n || clear) expr);
`endif

  `HFH_ARB_COVER(c_shadow, |shadow)
  `HFH_ARB_COVER(c_shadow_winner_bad, |shadow_winner_bad)
  `HFH_ARB_COVER(c_partial_cancel, |partial_cancel)
  `HFH_ARB_COVER(c_range_real, |range_real)
  `HFH_ARB_COVER(c_divert, divert_apply)
  `HFH_ARB_COVER(c_follow, |follow)
  `HFH_ARB_COVER(c_release_divert, stage1_cand && stage1_cand_release && divert_busy[0])
  `HFH_ARB_COVER(c_offer_direct, grant_offer)
  `HFH_ARB_COVER(c_release_direct, grant_release)
  `HFH_ARB_COVER(c_session_commit, |session_commit)
  `HFH_ARB_COVER(c_session_start, grant_offer && cand_start_q[1])
  `HFH_ARB_COVER(c_promote, grant_promote)
  `HFH_ARB_COVER(c_promote_next, promote_next)
  `HFH_ARB_COVER(c_first_held, |first_held)
  `HFH_ARB_COVER(c_beat_held, |beat_held)

  `undef HFH_ARB_COVER

`ifndef FORMAL
  // HIT COUNTS
  localparam int COVERS = 15;
  localparam string COVER_NAME[COVERS] = '{
      "c_shadow",
      "c_shadow_winner_bad",
      "c_partial_cancel",
      "c_range_real",
      "c_divert",
      "c_follow",
      "c_release_divert",
      "c_offer_direct",
      "c_release_direct",
      "c_session_commit",
      "c_session_start",
      "c_promote",
      "c_promote_next",
      "c_first_held",
      "c_beat_held"
  };
  logic [COVERS-1:0] cover_now;
  int unsigned hits[COVERS];

  assign cover_now = {
    |beat_held,
    |first_held,
    promote_next,
    grant_promote,
    grant_offer && cand_start_q[1],
    |session_commit,
    grant_release,
    grant_offer,
    stage1_cand && stage1_cand_release && divert_busy[0],
    |follow,
    divert_apply,
    |range_real,
    |partial_cancel,
    |shadow_winner_bad,
    |shadow
  };

  initial for (int k = 0; k < COVERS; k++) hits[k] = 0;

  always_ff @(posedge clk) begin
    if (rst_n && !clear) begin
      for (int k = 0; k < COVERS; k++) if (cover_now[k]) hits[k] <= hits[k] + 1;
    end
  end

  final begin
    for (int k = 0; k < COVERS; k++) begin
      $display("hfh_arb_prop_chk: %s hit %0d times", COVER_NAME[k], hits[k]);
    end
  end
`endif

endmodule

bind hfh_arb hfh_arb_prop_chk #(
    .CHANNELS(CHANNELS)
) u_hfh_arb_prop_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .clear                 (clear),
    .rx_hdr_valid          (rx_hdr_valid),
    .rx_hdr_kind           (rx_hdr_kind),
    .rx_hdr_count          (rx_hdr_count),
    .rx_hdr_tag            (rx_hdr_tag),
    .rx_fc_valid           (rx_fc_valid),
    .rx_fc_tag             (rx_fc_tag),
    .msg_done_valid        (msg_done_valid),
    .msg_done_channel      (msg_done_channel),
    .chan_rst_valid        (chan_rst_valid),
    .chan_rst_busy         (chan_rst_busy),
    .arb_chan_clear_valid  (arb_chan_clear_valid),
    .arb_chan_clear_channel(arb_chan_clear_channel),
    .arb_dec_valid         (arb_dec_valid),
    .arb_dec_action        (arb_dec_action),
    .arb_dec_channel       (arb_dec_channel),
    .arb_dec_seq           (arb_dec_seq),
    .arb_dec_skip          (arb_dec_skip),
    .arb_dec_count         (arb_dec_count),
    .arb_dec_seqw          (arb_dec_seqw),
    .arb_dec_flags         (arb_dec_flags),
    .arb_dec_epoch         (arb_dec_epoch),
    .arb_dec_handle        (arb_dec_handle),
    .arb_dec_winner        (arb_dec_winner),
    .arb_chk_valid         (arb_chk_valid),
    .arb_chk_bad           (arb_chk_bad),
    .arb_res_valid         (arb_res_valid),
    .arb_res_bad           (arb_res_bad),
    .arb_res_handle        (arb_res_handle),
    .hold_cand_valid       (hold_cand_valid),
    .hold_cand_ready       (hold_cand_ready),
    .hold_cand_release     (hold_cand_release),
    .hold_cand_handle      (hold_cand_handle),
    .hold_cand_channel     (hold_cand_channel),
    .hold_cand_start       (hold_cand_start),
    .arb_grant_valid       (arb_grant_valid),
    .arb_grant_action      (arb_grant_action),
    .arb_grant_handle      (arb_grant_handle),
    .arb_grant_flags       (arb_grant_flags),
    .arb_grant_winner      (arb_grant_winner),
    .msg_admit_valid       (msg_admit_valid),
    .msg_admit_divert      (msg_admit_divert),
    .msg_admit_index       (msg_admit_index),
    .msg_admit_channel     (msg_admit_channel),
    .msg_admit_follow      (msg_admit_follow),
    .dec_cancel_first      (dec_cancel_first),
    .divert_apply          (divert_apply),
    .divert_busy           (divert_busy),
    .stage1_cand           (h1_cand),
    .stage1_cand_release   (h1_cand_release),
    .first_held            (dec_first & ~dec_direct)
);
