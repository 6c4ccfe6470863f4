module hfh_arb_chk #(
    parameter int CHANNELS = 64
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic [3:0] rx_hdr_valid,
    input logic [4*6-1:0] rx_hdr_channel,
    input logic [5:0] msg_done_valid,
    input logic [6*6-1:0] msg_done_channel,
    input logic chan_rst_valid,
    input logic [5:0] chan_rst_channel,
    input logic [3:0] arb_dec_valid,
    input logic [4*2-1:0] arb_dec_action,
    input logic [4*6-1:0] arb_dec_channel,
    input logic [4*64-1:0] arb_dec_seq,
    input logic [4*16-1:0] arb_dec_skip,
    input logic [4*16-1:0] arb_dec_count,
    input logic [4*11-1:0] arb_dec_plen,
    input logic [4*3-1:0] arb_dec_poff,
    input logic [4*8-1:0] arb_dec_moff,
    input logic [4*4-1:0] arb_dec_lenfmt,
    input logic [4*4-1:0] arb_dec_seqw,
    input logic [4*64-1:0] arb_dec_time,
    input logic [4*3-1:0] arb_dec_flags,
    input logic [3:0] arb_dec_epoch,
    input logic [3:0] arb_chk_valid,
    input logic [3:0] arb_chk_bad,
    input logic [4*6-1:0] arb_chk_channel,
    input logic [4*64-1:0] arb_chk_first,
    input logic [4*64-1:0] arb_chk_end,
    input logic [4*64-1:0] arb_chk_time,
    input logic chan_rst_busy,
    input logic arb_chan_clear_valid,
    input logic [5:0] arb_chan_clear_channel,
    input logic [7:0] stat_state,
    input logic [63:0] stat_expect,
    input logic [13*3-1:0] arb_event,
    input logic [14*3-1:0] arb_fx_event,
    input logic fix_dec_valid,
    input logic [1:0] fix_dec_action,
    input logic [5:0] fix_dec_channel,
    input logic fix_chk_valid,
    input logic [3:0] rec_valid,
    input logic [4*6-1:0] rec_channel,
    input logic [4*64-1:0] rec_restore,
    input logic [CHANNELS*8-1:0] chan_count,
    input logic [4:0] hold_hdl_valid,
    input logic [5*10-1:0] hold_hdl_handle,
    input logic [4*10-1:0] arb_dec_handle,
    input logic [9:0] fix_dec_handle,
    input logic [4:0] arb_res_valid,
    input logic [5*10-1:0] arb_res_handle,
    input logic hold_cand_valid,
    input logic hold_cand_ready,
    input logic hold_cand_release,
    input logic [5:0] hold_cand_channel,
    input logic [9:0] hold_cand_handle,
    input logic [63:0] hold_cand_seq,
    input logic [15:0] hold_cand_count,
    input logic [15:0] hold_cand_index,
    input logic hold_cand_good,
    input logic hold_cand_start,
    input logic hold_cand_recovered,
    input logic arb_grant_valid,
    input logic [1:0] arb_grant_action,
    input logic [9:0] arb_grant_handle,
    input logic [2:0] arb_grant_flags,
    input logic [9:0] arb_grant_winner,
    input logic [5:0] msg_admit_valid,
    input logic [5:0] msg_admit_divert,
    input logic [5:0] msg_admit_follow,
    input logic [6*6-1:0] msg_admit_channel,
    input logic [5:0] admit_push,
    input logic [5:0] admit_empty,
    input logic [5:0] admit_full,
    input logic [6*6-1:0] admit_report_channel,
    input logic [5:0] admit_order_error,
    input logic divert_apply,
    input logic divert_toggle,
    input logic [5:0] divert_channel,
    input logic [3:0] divert_busy,
    input logic [3:0] stage0_valid,
    input logic [4*6-1:0] stage0_channel,
    input logic [3:0] stage1_valid,
    input logic [4*6-1:0] stage1_channel,
    input logic stage1_cand,
    input logic [3:0] check_valid,
    input logic [3:0] beat_advance,
    input logic [3:0] keep_ok,
    input logic [3:0] hold_drop
);

  localparam int LINES = 4;
  localparam int LANES = 6;
  localparam logic [1:0] ACT_DISCARD = 2'd0;
  localparam logic [1:0] ACT_DIRECT = 2'd1;
  localparam logic [1:0] ACT_SHADOW = 2'd3;
  localparam int SOURCES = 5;
  localparam int HOLD_LANE = 5;

  // CANDIDATES IN FLIGHT
  // A transfer is answered two cycles later. A range release puts no packet in a lane.
  logic cand_xfer;
  logic [1:0] cand_stage;
  logic [1:0] cand_release_q;
  logic [1:0] cand_good_q;
  logic [11:0] cand_channel_q;
  logic [19:0] cand_handle_q;
  logic grant_packet;
  logic [5:0] grant_channel;

  assign cand_xfer = hold_cand_valid && hold_cand_ready;
  assign grant_packet = arb_grant_valid && arb_grant_action == ACT_DIRECT && !cand_release_q[1];
  assign grant_channel = cand_channel_q[11:6];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_stage <= '0;
    end else if (clear) begin
      cand_stage <= '0;
    end else begin
      cand_stage <= {cand_stage[0], cand_xfer};
    end
  end

  always_ff @(posedge clk) begin
    cand_release_q <= {cand_release_q[0], hold_cand_release};
    cand_good_q    <= {cand_good_q[0], hold_cand_good};
    cand_channel_q <= {cand_channel_q[5:0], hold_cand_channel};
    cand_handle_q  <= {cand_handle_q[9:0], hold_cand_handle};
  end

  // REFERENCE COUNTS FROM THE PORTS
  logic [LINES-1:0] hdr_stage1;
  logic [LINES-1:0] hdr_stage2;
  logic [LINES*6-1:0] hdr_channel1;
  logic [LINES*6-1:0] hdr_channel2;
  logic [15:0] hdr_count[LINES];
  logic [15:0] dec_count[LINES];
  logic [LINES-1:0] open_direct;  // direct decision whose check result has not come
  logic [7:0] in_lane[LANES][CHANNELS];
  logic reset_busy_seen;
  logic [5:0] reset_channel;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_stage1   <= '0;
      hdr_stage2   <= '0;
      hdr_channel1 <= '0;
      hdr_channel2 <= '0;
      open_direct  <= '0;
      for (int l = 0; l < LINES; l++) begin
        hdr_count[l] <= '0;
        dec_count[l] <= '0;
      end
      for (int m = 0; m < LANES; m++) for (int c = 0; c < CHANNELS; c++) in_lane[m][c] <= '0;
      reset_busy_seen <= 1'b0;
      reset_channel   <= '0;
    end else if (clear) begin
      hdr_stage1  <= '0;
      hdr_stage2  <= '0;
      open_direct <= '0;
      for (int l = 0; l < LINES; l++) begin
        hdr_count[l] <= '0;
        dec_count[l] <= '0;
      end
      for (int m = 0; m < LANES; m++) for (int c = 0; c < CHANNELS; c++) in_lane[m][c] <= '0;
      reset_busy_seen <= 1'b0;
    end else begin
      hdr_stage1   <= rx_hdr_valid;
      hdr_stage2   <= hdr_stage1;
      hdr_channel1 <= rx_hdr_channel;
      hdr_channel2 <= hdr_channel1;
      for (int l = 0; l < LINES; l++) begin
        hdr_count[l] <= hdr_count[l] + 16'(rx_hdr_valid[l]);
        dec_count[l] <= dec_count[l] + 16'(arb_dec_valid[l]);
        if (arb_dec_valid[l] && arb_dec_action[l*2+:2] == ACT_DIRECT) open_direct[l] <= 1'b1;
        else if (arb_chk_valid[l]) open_direct[l] <= 1'b0;
      end
      for (int m = 0; m < LANES; m++) begin
        for (int c = 0; c < CHANNELS; c++) begin
          in_lane[m][c] <= in_lane[m][c] +
              8'(m < LINES && arb_dec_valid[m] && arb_dec_action[m*2+:2] == ACT_DIRECT &&
                 arb_dec_channel[m*6+:6] == c) +
              8'(m == 4 && fix_dec_valid && fix_dec_action == ACT_DIRECT && fix_dec_channel == c) +
              8'(m == HOLD_LANE && grant_packet && grant_channel == c) -
              8'(msg_done_valid[m] && msg_done_channel[m*6+:6] == c);
        end
      end
      if (chan_rst_valid && !chan_rst_busy) reset_channel <= chan_rst_channel;
      reset_busy_seen <= chan_rst_busy;
    end
  end

  function automatic logic [9:0] channel_in_lanes(logic [5:0] c);
    logic [9:0] sum;
    sum = '0;
    for (int m = 0; m < LANES; m++) sum += 10'(in_lane[m][c]);
    return sum;
  endfunction

  function automatic logic channel_pending(logic [5:0] c);
    for (int l = 0; l < LINES; l++) if (rec_valid[l] && rec_channel[l*6+:6] == c) return 1'b1;
    return 1'b0;
  endfunction

  // Serial order within a sequence width of 1 to 8 bytes: a is before b.
  function automatic logic seq_before(logic [63:0] a, logic [63:0] b, logic [3:0] bytes);
    logic [63:0] diff;
    diff = a - b;
    return diff[{bytes[2:0] - 3'd1, 3'b111}];
  endfunction

  // A line copy kept as a shadow ends after d of its channel's pending winner. The winner's
  // record is written at the latest in the decision's stage 1 cycle and is still valid one
  // cycle later, when the decision leaves. The upper bound is not asserted against the
  // record, because a diversion of an earlier packet moves E below a follow winner's d.
  function automatic logic shadow_after_d(int l);
    logic [63:0] last;
    last = arb_dec_seq[l*64+:64] + 64'(arb_dec_count[l*16+:16]);
    for (int k = 0; k < LINES; k++) begin
      if (rec_valid[k] && rec_channel[k*6+:6] == arb_dec_channel[l*6+:6] &&
          seq_before(rec_restore[k*64+:64], last, arb_dec_seqw[l*4+:4]))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // DECISIONS
  // Every property is one boolean expression per clock, so formal tools take it as is.
  generate
    for (genvar l = 0; l < LINES; l++) begin : g_line
      logic direct;
      assign direct = arb_dec_valid[l] && arb_dec_action[l*2+:2] == ACT_DIRECT;

      // One decision per header on its own lane, two cycles later and in order.
      a_dec_latency :
      assert property (@(posedge clk) disable iff (!rst_n || clear)
          arb_dec_valid[l] == hdr_stage2[l] &&
          (!arb_dec_valid[l] || arb_dec_channel[l*6+:6] == hdr_channel2[l*6+:6]));

      a_dec_count :
      assert property (@(posedge clk) disable iff (!rst_n || clear)
          hdr_count[l] - dec_count[l] <= 16'd2);

      a_shadow_after_d :
      assert property (@(posedge clk) disable iff (!rst_n || clear)
          !(arb_dec_valid[l] && arb_dec_action[l*2+:2] == ACT_SHADOW) || shadow_after_d(l));

      // A check result follows its direct decision, once, and before the lane's next one.
      a_chk_after_direct :
      assert property (@(posedge clk) disable iff (!rst_n || clear)
          !arb_chk_valid[l] || open_direct[l]);

      a_chk_before_next_direct :
      assert property (@(posedge clk) disable iff (!rst_n || clear)
          !direct || !open_direct[l] || arb_chk_valid[l]);

      // A channel has packets in at most one lane.
      for (genvar m = 0; m < LANES; m++) begin : g_other
        if (m != l) begin : g_ne
          a_one_lane :
          assert property (@(posedge clk) disable iff (!rst_n || clear)
              !direct || in_lane[m][arb_dec_channel[l*6+:6]] == 8'd0);
        end
        if (m < LINES && m > l) begin : g_same_cycle
          a_one_lane_cycle :
          assert property (@(posedge clk) disable iff (!rst_n || clear)
              !(direct && arb_dec_valid[m] && arb_dec_action[m*2+:2] == ACT_DIRECT &&
                arb_dec_channel[l*6+:6] == arb_dec_channel[m*6+:6]));
        end
      end

      // At most one pending winner per channel.
      for (genvar k = l + 1; k < LINES; k++) begin : g_pair
        a_one_pending :
        assert property (@(posedge clk) disable iff (!rst_n)
            !(rec_valid[l] && rec_valid[k] && rec_channel[l*6+:6] == rec_channel[k*6+:6]));
      end

`ifndef FORMAL
      a_dec_known :
      assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
          {arb_dec_valid[l], arb_chk_valid[l]}
      ));

      a_dec_fields_known :
      assert property (@(posedge clk) disable iff (!rst_n) !arb_dec_valid[l] || !$isunknown(
          {arb_dec_action[l*2+:2], arb_dec_channel[l*6+:6],
              arb_dec_seq[l*64+:64], arb_dec_skip[l*16+:16], arb_dec_count[l*16+:16],
              arb_dec_plen[l*11+:11], arb_dec_poff[l*3+:3], arb_dec_moff[l*8+:8],
              arb_dec_lenfmt[l*4+:4], arb_dec_seqw[l*4+:4], arb_dec_time[l*64+:64],
              arb_dec_flags[l*3+:3], arb_dec_epoch[l]}
      ));

      a_chk_fields_known :
      assert property (@(posedge clk) disable iff (!rst_n) !arb_chk_valid[l] || !$isunknown(
          {arb_chk_bad[l], arb_chk_channel[l*6+:6],
              arb_chk_first[l*64+:64], arb_chk_end[l*64+:64], arb_chk_time[l*64+:64]}
      ));
`endif
    end

    // Environment: the message unit reports only packets it holds. The admission queue of
    // a lane holds every direct packet until its report, so it must never overflow.
    for (genvar m = 0; m < LANES; m++) begin : g_lane
      a_done_known_packet :
      assert property (@(posedge clk) disable iff (!rst_n || clear)
          !msg_done_valid[m] || in_lane[m][msg_done_channel[m*6+:6]] != 8'd0);

      a_admit_known_packet :
      assert property (@(posedge clk) disable iff (!rst_n || clear)
          !msg_admit_valid[m] || !admit_empty[m]);

      a_admit_room :
      assert property (@(posedge clk) disable iff (!rst_n || clear)
          !admit_push[m] || !admit_full[m]);

      a_admit_channel :
      assert property (@(posedge clk) disable iff (!rst_n || clear)
          !msg_admit_valid[m] || admit_empty[m] ||
          msg_admit_channel[m*6+:6] == admit_report_channel[m*6+:6]);

      // A follow is a diversion, and only lanes 0 to 3 divert.
      a_follow_divert :
      assert property (@(posedge clk) disable iff (!rst_n || clear)
          !msg_admit_valid[m] || !msg_admit_follow[m] || msg_admit_divert[m]);

      if (m >= LINES) begin : g_no_divert
        a_lane_no_divert :
        assert property (@(posedge clk) disable iff (!rst_n || clear)
            !msg_admit_valid[m] || !msg_admit_divert[m]);
      end

      // A packet decided before the E write of a diversion of its channel from its own lane
      // must be diverted whole as a follow, or it would overtake the diverted messages.
      a_follow_order :
      assert property (@(posedge clk) disable iff (!rst_n || clear) !admit_order_error[m]);
    end

    // An E write or epoch toggle never meets a header or check of its channel in flight, so
    // every decision's E and epoch agree.
    logic divert_block;

    always_comb begin
      divert_block = 1'b0;
      for (int l = 0; l < LINES; l++) begin
        if ((check_valid[l] && rec_valid[l] && rec_channel[l*6+:6] == divert_channel) ||
            (stage1_valid[l] && stage1_channel[l*6+:6] == divert_channel) ||
            (stage0_valid[l] && stage0_channel[l*6+:6] == divert_channel))
          divert_block = 1'b1;
      end
    end

    a_divert_alone :
    assert property (@(posedge clk) disable iff (!rst_n || clear)
        !((divert_apply || divert_toggle) && divert_block));

    a_divert_toggles :
    assert property (@(posedge clk) disable iff (!rst_n || clear) divert_apply == divert_toggle);

    // A range release moves E forward, so it is never granted while a diversion of its
    // channel can still move E back: none in flight, and no packet of the channel in a lane
    // that diverts.
    logic release_flight_q;

    always_ff @(posedge clk) release_flight_q <= stage1_cand && divert_busy[0];

    a_release_divert :
    assert property (@(posedge clk) disable iff (!rst_n || clear)
        !(arb_grant_valid && cand_stage[1] && cand_release_q[1] &&
          arb_grant_action == ACT_DIRECT && release_flight_q));

    for (genvar m = 0; m < LINES; m++) begin : g_release_lane
      a_release_lane :
      assert property (@(posedge clk) disable iff (!rst_n || clear)
          !(arb_grant_valid && cand_stage[1] && cand_release_q[1] &&
            arb_grant_action == ACT_DIRECT && in_lane[m][grant_channel] != 8'd0));
    end

    // A hold lane packet also needs its channel out of every other lane.
    for (genvar m = 0; m < LANES; m++) begin : g_hold_lane
      if (m != HOLD_LANE) begin : g_ne
        a_one_lane_hold :
        assert property (@(posedge clk) disable iff (!rst_n || clear)
            !grant_packet || in_lane[m][grant_channel] == 8'd0);
      end
    end

    // A header that finds 255 packets of its channel in the lanes is held, so the count
    // never wraps.
    for (genvar c = 0; c < CHANNELS; c++) begin : g_chan
      logic [7:0] count_q;

      always_ff @(posedge clk) count_q <= chan_count[c*8+:8];

      a_count_no_wrap :
      assert property (@(posedge clk) disable iff (!rst_n || clear)
          !(count_q == 8'hFF && chan_count[c*8+:8] == 8'd0));
    end
  endgenerate

  // HOLD PORTS
  // Every decision other than a discard carries the source's ready handle, and every kept
  // packet gets exactly one check result, by handle, after its decision.
  logic [SOURCES-1:0] kept;
  logic [SOURCES*10-1:0] kept_handle;
  logic [SOURCES-1:0] res_open;  // kept packet whose check result has not come
  logic [SOURCES*10-1:0] res_handle_q;

  always_comb begin
    for (int l = 0; l < LINES; l++) begin
      kept[l] = arb_dec_valid[l] && arb_dec_action[l*2+:2] != ACT_DISCARD;
      kept_handle[l*10+:10] = arb_dec_handle[l*10+:10];
    end
    kept[4] = fix_dec_valid && fix_dec_action != ACT_DISCARD;
    kept_handle[40+:10] = fix_dec_handle;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_open <= '0;
    end else if (clear) begin
      res_open <= '0;
    end else begin
      for (int g = 0; g < SOURCES; g++) begin
        if (kept[g]) res_open[g] <= 1'b1;
        else if (arb_res_valid[g]) res_open[g] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int g = 0; g < SOURCES; g++) begin
      if (kept[g]) res_handle_q[g*10+:10] <= kept_handle[g*10+:10];
    end
  end

  generate
    for (genvar g = 0; g < SOURCES; g++) begin : g_source
      a_handle_ready :
      assert property (@(posedge clk) disable iff (!rst_n || clear)
          !kept[g] || (hold_hdl_valid[g] && kept_handle[g*10+:10] == hold_hdl_handle[g*10+:10]));

      a_res_after_decision :
      assert property (@(posedge clk) disable iff (!rst_n || clear)
          !arb_res_valid[g] ||
          (res_open[g] && arb_res_handle[g*10+:10] == res_handle_q[g*10+:10]));

      a_res_before_next_kept :
      assert property (@(posedge clk) disable iff (!rst_n || clear)
          !kept[g] || !res_open[g] || arb_res_valid[g]);
    end
  endgenerate

  // The candidate holds its fields until it is taken, and gets one grant two cycles later.
  localparam int CAND_W = 1 + 6 + 10 + 64 + 16 + 16 + 3;
  logic cand_wait_q;
  logic [CAND_W-1:0] cand_fields;
  logic [CAND_W-1:0] cand_fields_q;

  assign cand_fields = {
    hold_cand_release,
    hold_cand_channel,
    hold_cand_handle,
    hold_cand_seq,
    hold_cand_count,
    hold_cand_index,
    hold_cand_good,
    hold_cand_start,
    hold_cand_recovered
  };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cand_wait_q <= 1'b0;
    else cand_wait_q <= !clear && hold_cand_valid && !hold_cand_ready;
  end

  always_ff @(posedge clk) cand_fields_q <= cand_fields;

  a_cand_hold :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      !cand_wait_q || (hold_cand_valid && cand_fields == cand_fields_q));

  a_grant_latency :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      arb_grant_valid == cand_stage[1] &&
      (!arb_grant_valid || arb_grant_handle == cand_handle_q[19:10]));

  // An offer answered SHADOW is decided after the frame checks of its stage 1 cycle, so its
  // winner's result comes in the cycle after the grant at the earliest.
  function automatic logic res_of(logic [9:0] handle);
    for (int g = 0; g < SOURCES; g++) begin
      if (arb_res_valid[g] && arb_res_handle[g*10+:10] == handle) return 1'b1;
    end
    return 1'b0;
  endfunction

  a_grant_shadow_before_res :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      !(arb_grant_valid && arb_grant_action == ACT_SHADOW) || !res_of(arb_grant_winner));

  // A grant with the session flag starts a session or ends a promotion, and both take only
  // a packet whose check passed.
  a_session_grant_good :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      !(arb_grant_valid && arb_grant_flags[1]) ||
      (arb_grant_action == ACT_DIRECT && cand_good_q[1] && !cand_release_q[1]));

  // SESSION AND GAP FLAGS
  // A message with the session flag never carries the gap flag, on a line decision or on a
  // grant from hold.
  for (genvar gl = 0; gl < LINES; gl++) begin : g_flags
    a_session_no_gap :
    assert property (@(posedge clk) disable iff (!rst_n || clear)
        !(arb_dec_valid[gl] && arb_dec_flags[gl*3+1] && arb_dec_flags[gl*3]));
  end

  a_grant_session_no_gap :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      !(arb_grant_valid && arb_grant_flags[1] && arb_grant_flags[0]));

  // HEARTBEATS AND DROPS
  // A heartbeat, an end of session or a held one offered without messages never moves E.
  // A packet is dropped as HOLD_DROP only when its source has no ready handle or still
  // keeps a packet whose check is open, so a first packet that cannot go direct is held.
  for (genvar gl = 0; gl < LINES; gl++) begin : g_beat
    a_beat_no_advance :
    assert property (@(posedge clk) disable iff (!rst_n || clear) !beat_advance[gl]);

    a_drop_no_handle :
    assert property (@(posedge clk) disable iff (!rst_n || clear)
        !(hold_drop[gl] && keep_ok[gl]));
  end

  // CHANNEL RESET
  // Busy falls only with nothing of the channel in flight, and with the clear pulse.
  logic reset_fall;
  assign reset_fall = reset_busy_seen && !chan_rst_busy;

  a_reset_fall_idle :
  assert property (@(posedge clk) disable iff (!rst_n || clear) !reset_fall || (channel_in_lanes(
      reset_channel
  ) == 10'd0 && !channel_pending(
      reset_channel
  )));

  a_reset_clear_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      arb_chan_clear_valid == reset_fall &&
      (!arb_chan_clear_valid || arb_chan_clear_channel == reset_channel));

  // COUNTER EVENTS
  // Headers in stage 1 are lost with a datapath clear, so they count nothing.
  logic clear_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) clear_seen <= 1'b0;
    else clear_seen <= clear;
  end

  a_event_after_clear :
  assert property (@(posedge clk) disable iff (!rst_n) !clear_seen || arb_event == '0);

  // The arbiter raises only REPLIES_UNMATCHED on fx_event, for a discarded recovery-line
  // packet, so at most one per cycle.
  localparam int FX_UNMATCHED = 13;

  // A rebuilt packet's good check follows its direct decision by one cycle.
  logic fix_direct_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) fix_direct_q <= 1'b0;
    else fix_direct_q <= !clear && fix_dec_valid && fix_dec_action == ACT_DIRECT;
  end

  a_fix_chk :
  assert property (@(posedge clk) disable iff (!rst_n || clear) fix_chk_valid == fix_direct_q);

  a_fx_after_clear :
  assert property (@(posedge clk) disable iff (!rst_n) !clear_seen || arb_fx_event == '0);

  a_fx_unmatched_only :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      (arb_fx_event & ~(42'h7 << (3 * FX_UNMATCHED))) == '0 &&
      arb_fx_event[3*FX_UNMATCHED+:3] <= 3'd1);

  a_fx_unmatched_discard :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      arb_fx_event[3*FX_UNMATCHED+:3] == 3'd0 ||
      (arb_dec_valid[3] && arb_dec_action[3*2+:2] == 2'd0));

  // STAGE 1 CHANNEL
  // The stage 1 reads of the channel state decode the stage 0 channel one cycle ahead, so
  // a stage 1 header must always carry the channel it had in stage 0.
  logic [LINES*6-1:0] stage0_channel_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage0_channel_q <= '0;
    end else begin
      stage0_channel_q <= stage0_channel;
    end
  end

  a_stage1_channel :
  assert property (@(posedge clk) disable iff (!rst_n) stage1_channel == stage0_channel_q);

`ifndef FORMAL
  a_status_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {chan_rst_busy, arb_chan_clear_valid, arb_event, stat_state, stat_expect}
  ));
`endif

endmodule

bind hfh_arb hfh_arb_chk #(
    .CHANNELS(CHANNELS)
) u_hfh_arb_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .clear                 (clear),
    .rx_hdr_valid          (rx_hdr_valid),
    .rx_hdr_channel        (rx_hdr_channel),
    .msg_done_valid        (msg_done_valid),
    .msg_done_channel      (msg_done_channel),
    .chan_rst_valid        (chan_rst_valid),
    .chan_rst_channel      (chan_rst_channel),
    .arb_dec_valid         (arb_dec_valid),
    .arb_dec_action        (arb_dec_action),
    .arb_dec_channel       (arb_dec_channel),
    .arb_dec_seq           (arb_dec_seq),
    .arb_dec_skip          (arb_dec_skip),
    .arb_dec_count         (arb_dec_count),
    .arb_dec_plen          (arb_dec_plen),
    .arb_dec_poff          (arb_dec_poff),
    .arb_dec_moff          (arb_dec_moff),
    .arb_dec_lenfmt        (arb_dec_lenfmt),
    .arb_dec_seqw          (arb_dec_seqw),
    .arb_dec_time          (arb_dec_time),
    .arb_dec_flags         (arb_dec_flags),
    .arb_dec_epoch         (arb_dec_epoch),
    .arb_chk_valid         (arb_chk_valid),
    .arb_chk_bad           (arb_chk_bad),
    .arb_chk_channel       (arb_chk_channel),
    .arb_chk_first         (arb_chk_first),
    .arb_chk_end           (arb_chk_end),
    .arb_chk_time          (arb_chk_time),
    .chan_rst_busy         (chan_rst_busy),
    .arb_chan_clear_valid  (arb_chan_clear_valid),
    .arb_chan_clear_channel(arb_chan_clear_channel),
    .stat_state            (stat_state),
    .stat_expect           (stat_expect),
    .arb_event             (arb_event),
    .arb_fx_event          (arb_fx_event),
    .fix_dec_valid         (fix_dec_valid),
    .fix_dec_action        (fix_dec_action),
    .fix_dec_channel       (fix_dec_channel),
    .fix_chk_valid         (fix_chk_valid),
    .rec_valid             (rec_valid),
    .rec_channel           (rec_channel),
    .rec_restore           (rec_restore),
    .chan_count            (chan_count),
    .hold_hdl_valid        (hold_hdl_valid),
    .hold_hdl_handle       (hold_hdl_handle),
    .arb_dec_handle        (arb_dec_handle),
    .fix_dec_handle        (fix_dec_handle),
    .arb_res_valid         (arb_res_valid),
    .arb_res_handle        (arb_res_handle),
    .hold_cand_valid       (hold_cand_valid),
    .hold_cand_ready       (hold_cand_ready),
    .hold_cand_release     (hold_cand_release),
    .hold_cand_channel     (hold_cand_channel),
    .hold_cand_handle      (hold_cand_handle),
    .hold_cand_seq         (hold_cand_seq),
    .hold_cand_count       (hold_cand_count),
    .hold_cand_index       (hold_cand_index),
    .hold_cand_good        (hold_cand_good),
    .hold_cand_start       (hold_cand_start),
    .hold_cand_recovered   (hold_cand_recovered),
    .arb_grant_valid       (arb_grant_valid),
    .arb_grant_action      (arb_grant_action),
    .arb_grant_handle      (arb_grant_handle),
    .arb_grant_flags       (arb_grant_flags),
    .arb_grant_winner      (arb_grant_winner),
    .msg_admit_valid       (msg_admit_valid),
    .msg_admit_divert      (msg_admit_divert),
    .msg_admit_follow      (msg_admit_follow),
    .msg_admit_channel     (msg_admit_channel),
    .admit_push            (push_valid),
    .admit_empty           (admit_empty),
    .admit_full            (admit_full),
    .admit_report_channel  (admit_report_channel),
    .admit_order_error     (admit_order_error),
    .divert_apply          (divert_apply),
    .divert_toggle         (divert_toggle),
    .divert_channel        (divert_channel),
    .divert_busy           (divert_busy),
    .stage0_valid          (in_valid),
    .stage0_channel        (in_channel),
    .stage1_valid          (h1_valid | h1_live),
    .stage1_channel        (h1_channel),
    .stage1_cand           (h1_cand),
    .check_valid           (f1_valid),
    .beat_advance          (dec_advance & (dec_heartbeat | dec_eos |
        {3'd0, h1_cand && h1_cand_empty && !h1_cand_release})),
    .keep_ok               (keep_ok),
    .hold_drop             (dec_hold_drop)
);
