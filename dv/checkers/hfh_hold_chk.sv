// Handle, candidate, range and hold-lane assertions for the ordering part of hfh_hold.

module hfh_hold_chk #(
    parameter int CHANNELS = 64
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic [4:0] take_valid,
    input logic [5*10-1:0] take_handle,
    input logic [4:0] hold_hdl_valid,
    input logic [5*10-1:0] hold_hdl_handle,
    input logic list_push,
    input logic [9:0] list_push_handle,
    input logic [10:0] handles_free,
    input logic free_valid,
    input logic free_ready,
    input logic [9:0] free_handle,
    input logic hold_cand_valid,
    input logic hold_cand_ready,
    input logic hold_cand_release,
    input logic [5:0] hold_cand_channel,
    input logic [9:0] hold_cand_handle,
    input logic [63:0] hold_cand_seq,
    input logic arb_grant_valid,
    input logic rng_valid,
    input logic [1:0] rng_kind,
    input logic [5:0] rng_channel,
    input logic [1:0] rng_slot,
    input logic [63:0] rng_first,
    input logic [63:0] rng_end,
    input logic [CHANNELS*3-1:0] chan_top,
    input logic hold_dec_valid,
    input logic hold_chk_valid,
    input logic st_rel_valid,
    input logic st_rel_ready,
    input logic [9:0] st_rel_handle,
    input logic [4:0] slot_live,
    input logic [5*10-1:0] slot_handle,
    input logic [5*2-1:0] slot_kind,
    input logic [4:0] slot_res,
    input logic [4:0] slot_admit,
    input logic [3:0] arb_dec_valid,
    input logic [4*2-1:0] arb_dec_action,
    input logic [4*6-1:0] arb_dec_channel,
    input logic [4*3-1:0] arb_dec_flags,
    input logic hold_cand_good,
    input logic hold_cand_start,
    input logic [CHANNELS-1:0] seg_any,
    input logic [63:0] hold_chan_busy,
    input logic session_promote_valid,
    input logic [5:0] session_walk_channel,
    input logic [CHANNELS-1:0] session_started,
    input logic [CHANNELS-1:0] session_list_valid,
    input logic [CHANNELS*10-1:0] session_list_head,
    input logic session_offer_valid,
    input logic [9:0] session_offer_handle,
    input logic [5:0] session_offer_channel,
    input logic slot_place_valid,
    input logic slot_place_ready,
    input logic slot_place_new,
    input logic slot_place_after,
    input logic [5:0] slot_place_channel,
    input logic slot_place_shadow,
    input logic slot_place_session,
    input logic [4:0] admit_push,
    input logic [4:0] admit_full,
    input logic [4:0] admit_withhold,
    input logic [4:0] hdl_ready,
    input logic [CHANNELS-1:0] chan_busy,
    input logic [CHANNELS-1:0] chan_lock,
    input logic pop_valid,
    input logic [5:0] pop_channel,
    input logic bounds_we,
    input logic [5:0] bounds_waddr,
    input logic bounds_re,
    input logic [5:0] bounds_raddr,
    input logic park_we,
    input logic [5:0] park_waddr,
    input logic park_re,
    input logic [5:0] park_raddr,
    input logic park_new,
    input logic park_had,
    input logic park_place,
    input logic park_prefix,
    input logic walk_start,
    input logic walk_may,
    input logic [CHANNELS-1:0] chan_offer_want,
    input logic [CHANNELS-1:0] chan_rel_want,
    input logic hold_shadow_lost_valid,
    input logic [9:0] hold_shadow_lost_handle
);

  localparam int HANDLES = 1024;
  localparam logic [1:0] RNG_OPEN = 2'd0;
  localparam logic [1:0] RNG_CLOSE = 2'd3;
  localparam logic [1:0] ACT_HOLD = 2'd2;

  // HANDLE OWNERSHIP
  // A handle is live from its take until it is back on the free list, and freed from the
  // accepted free request until then.
  logic [HANDLES-1:0] live_q;
  logic [HANDLES-1:0] freed_q;
  int live_count;
  int ready_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n || clear) begin
      live_q  <= '0;
      freed_q <= '0;
    end else begin
      for (int g = 0; g < 5; g++) begin
        if (take_valid[g]) begin
          live_q[take_handle[g*10+:10]] <= 1'b1;
        end
      end
      if (free_valid && free_ready) begin
        freed_q[free_handle] <= 1'b1;
      end
      if (list_push) begin
        live_q[list_push_handle]  <= 1'b0;
        freed_q[list_push_handle] <= 1'b0;
      end
    end
  end

  always_comb begin
    live_count  = 0;
    ready_count = 0;
    for (int h = 0; h < HANDLES; h++) begin
      live_count += int'(live_q[h]);
    end
    for (int g = 0; g < 5; g++) begin
      ready_count += int'(hdl_ready[g]);  // withheld handles included
    end
  end

  always @(posedge clk) begin
    if (rst_n && !clear) begin
      for (int g = 0; g < 5; g++) begin
        a_take_ready :
        assert (!take_valid[g] || (hold_hdl_valid[g] &&
                                   take_handle[g*10+:10] == hold_hdl_handle[g*10+:10]))
        else $error("%m: source %0d took a handle that was not its ready handle", g);
        a_take_free :
        assert (!take_valid[g] || !live_q[take_handle[g*10+:10]])
        else $error("%m: handle %0d taken while it is live", take_handle[g*10+:10]);
        for (int r = g + 1; r < 5; r++) begin
          a_ready_unique :
          assert (!(hold_hdl_valid[g] && hold_hdl_valid[r] &&
                    hold_hdl_handle[g*10+:10] == hold_hdl_handle[r*10+:10]))
          else $error("%m: sources %0d and %0d hold the same ready handle", g, r);
        end
        // A source register must be settled before its source's next kept packet. Only a
        // packet released with its check open may still be there, since its check goes to
        // the release queue by handle, and a direct packet, which moves to the admission
        // queue.
        a_slot_free :
        assert (!take_valid[g] || !slot_live[g] || slot_kind[g*2+:2] == 2'd3 ||
                slot_kind[g*2+:2] == 2'd2)
        else $error("%m: source %0d decided a kept packet while its register is busy (kind %0d, check %0d, admitted %0d)",
                    g, slot_kind[g*2+:2], slot_res[g], slot_admit[g]);
        a_admit_room :
        assert (!admit_push[g] || !admit_full[g])
        else $error("%m: admission queue of source %0d is full", g);
        a_take_withheld :
        assert (!take_valid[g] || !admit_withhold[g])
        else $error("%m: source %0d took a handle while it was withheld for its admission queue", g);
        for (int r = g + 1; r < 5; r++) begin
          a_slot_unique :
          assert (!(slot_live[g] && slot_live[r] &&
                    slot_handle[g*10+:10] == slot_handle[r*10+:10]))
          else $error("%m: source registers %0d and %0d hold the same handle", g, r);
        end
      end
      a_free_live :
      assert (!(free_valid && free_ready) || live_q[free_handle])
      else $error("%m: free of handle %0d that is not live", free_handle);
      a_free_once :
      assert (!(free_valid && free_ready) || !freed_q[free_handle])
      else $error("%m: handle %0d freed twice", free_handle);
      a_return_freed :
      assert (!list_push || freed_q[list_push_handle])
      else $error("%m: handle %0d returned without a free", list_push_handle);
      a_handle_count :
      assert (live_count + ready_count + int'(handles_free) == HANDLES)
      else $error("%m: %0d live, %0d ready and %0d free handles do not add up to %0d",
                  live_count, ready_count, handles_free, HANDLES);
      a_release_live :
      assert (!(st_rel_valid && st_rel_ready) || live_q[st_rel_handle])
      else $error("%m: release of handle %0d that is not live", st_rel_handle);
    end
  end

  // CANDIDATE PORT
  logic cand_wait_q;  // a candidate was taken and its grant has not come

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n || clear) begin
      cand_wait_q <= 1'b0;
    end else if (hold_cand_valid && hold_cand_ready) begin
      cand_wait_q <= 1'b1;
    end else if (arb_grant_valid) begin
      cand_wait_q <= 1'b0;
    end
  end

  // SHADOW REPORTS
  // A reported shadow keeps its handle until its own check, so the arbiter never meets
  // the handle bound to another packet.
  a_lost_live :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      hold_shadow_lost_valid |-> live_q[hold_shadow_lost_handle])
  else $error("%m: shadow report of handle %0d, which is not live", hold_shadow_lost_handle);

  a_cand_stable :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      hold_cand_valid && !hold_cand_ready |=> hold_cand_valid &&
      $stable({hold_cand_release, hold_cand_channel, hold_cand_handle, hold_cand_seq}))
  else $error("%m: candidate changed before it was taken");

  a_cand_one :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      cand_wait_q |-> !hold_cand_valid)
  else $error("%m: a second candidate while one waits for its grant");

  a_grant_expected :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      arb_grant_valid |-> cand_wait_q)
  else $error("%m: grant with no candidate waiting");

  // RANGES
  // Every range event must fit the slot's reported state, and an offered packet must not
  // lie beyond an open range of its channel.
  logic [CHANNELS*4-1:0] open_q;
  logic [63:0] end_q[CHANNELS*4];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n || clear) begin
      open_q <= '0;
    end else if (rng_valid) begin
      open_q[rng_channel*4+rng_slot] <= rng_kind != RNG_CLOSE;
      end_q[rng_channel*4+rng_slot]  <= rng_end;
    end
  end

  function automatic bit seq_before(input logic [63:0] a, input logic [63:0] b, input logic [2:0] top);
    logic [63:0] diff;
    diff = b - a;
    return diff != 0 && !diff[{top, 3'b111}];
  endfunction

  always @(posedge clk) begin
    if (rst_n && !clear) begin
      if (rng_valid) begin
        a_range_state :
        assert ((rng_kind == RNG_OPEN) != open_q[rng_channel*4+rng_slot])
        else $error("%m: range event %0d for channel %0d slot %0d in the wrong state",
                    rng_kind, rng_channel, rng_slot);
      end
      if (rng_valid && rng_kind != RNG_CLOSE) begin
        a_range_order :
        assert (!seq_before(rng_end, rng_first, chan_top[rng_channel*3+:3]))
        else $error("%m: channel %0d slot %0d range [%0d, %0d) starts beyond its end",
                    rng_channel, rng_slot, rng_first, rng_end);
      end
      if (hold_cand_valid && hold_cand_ready && !hold_cand_release) begin
        for (int k = 0; k < 4; k++) begin
          a_offer_no_range :
          assert (!open_q[hold_cand_channel*4+k] ||
                  !seq_before(end_q[hold_cand_channel*4+k], hold_cand_seq + 64'd1,
                          chan_top[hold_cand_channel*3+:3]))
          else $error("%m: channel %0d offered sequence %0d behind the open range of slot %0d",
                      hold_cand_channel, hold_cand_seq, k);
        end
      end
    end
  end

  // START OFFERS
  // The first packet of a new session is offered only after its check passed, never as
  // a range release.
  a_start_good :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      hold_cand_valid && hold_cand_start |-> hold_cand_good && !hold_cand_release)
  else $error("%m: start offer without a passed check or as a range release");

  // CHANNEL BUSY
  // A current-session HOLD decision raises its channel's busy flag in the next cycle, and
  // a channel with placed packets is busy.
  for (genvar line = 0; line < 4; line++) begin : g_busy_line
    a_busy_after_hold :
    assert property (@(posedge clk) disable iff (!rst_n || clear)
        arb_dec_valid[line] && arb_dec_action[line*2+:2] == ACT_HOLD &&
        !arb_dec_flags[line*3+1] |=> hold_chan_busy[$past(arb_dec_channel[line*6+:6])])
    else $error("%m: channel of a HOLD decision on line %0d not busy in the next cycle", line);
  end

  for (genvar ch = 0; ch < CHANNELS; ch++) begin : g_busy_chan
    a_busy_segments :
    assert property (@(posedge clk) disable iff (!rst_n || clear)
        seg_any[ch] |=> hold_chan_busy[ch])
    else $error("%m: channel %0d has segments but is not busy", ch);
  end

  // HOLD LANE
  // A check result always follows the decision it belongs to.
  int decisions_q;
  int checks_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n || clear) begin
      decisions_q <= 0;
      checks_q <= 0;
    end else begin
      decisions_q <= decisions_q + int'(hold_dec_valid);
      checks_q <= checks_q + int'(hold_chk_valid);
    end
  end

  a_check_after_decision :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      hold_chk_valid |-> checks_q < decisions_q)
  else $error("%m: hold lane check result before its decision");

  // Every release gets its check result before the next decision, as on the line lanes.
  a_check_before_next :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      hold_dec_valid |-> checks_q == decisions_q)
  else $error("%m: hold lane decision while the one before has no check result");

  // SESSION STORE
  // The start offer is the head of its channel's list, which is its lowest packet.
  a_start_is_head :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      session_offer_valid |-> session_list_valid[session_offer_channel] &&
      session_list_head[session_offer_channel*10+:10] == session_offer_handle)
  else $error("%m: start offer of channel %0d is not the head of its list", session_offer_channel);

  // Only a started session's packets leave the store for the placement queue.
  a_promote_started :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      session_promote_valid |-> session_started[session_walk_channel])
  else $error("%m: session packet of channel %0d placed while its channel is not started",
              session_walk_channel);

  // A new-session packet is placed only when it belongs to the session that started.
  a_new_placed_started :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      slot_place_valid && slot_place_ready && slot_place_new && !slot_place_shadow &&
      !slot_place_session |-> session_started[slot_place_channel] && !slot_place_after)
  else $error("%m: new-session packet of channel %0d placed outside its started session",
              slot_place_channel);

  // SEGMENT TABLE
  // The bounds row of a channel is read in stage 1 and used up to stage 3 with no
  // forwarding, so nothing else may change the channel's segments in that time.
  a_pop_outside_pipeline :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      pop_valid |-> chan_lock[pop_channel] && !chan_busy[pop_channel])
  else $error("%m: head of channel %0d taken while it is unlocked or in the pipeline",
              pop_channel);

  a_bounds_read_apart :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      bounds_we && bounds_re |-> bounds_waddr != bounds_raddr)
  else $error("%m: bounds row of channel %0d read and written in one cycle", bounds_raddr);

  // The parked runs follow the same rule, and a channel never takes a run beyond its 60.
  a_park_read_apart :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      park_we && park_re |-> park_waddr != park_raddr)
  else $error("%m: parked run of channel %0d read and written in one cycle", park_raddr);

  a_park_one :
  assert property (@(posedge clk) disable iff (!rst_n || clear) park_new |-> !park_had)
  else $error("%m: a run inserted on channel %0d with every parked run taken", park_waddr);

  // Placement finds a packet's neighbours at the edge of the runs below it.
  a_park_prefix :
  assert property (@(posedge clk) disable iff (!rst_n || clear) park_place |-> park_prefix)
  else $error("%m: the parked runs below a packet are not a prefix of the table");

  // Stage 3 waits for the walk on a flag from stage 2, which must cover every walk.
  a_walk_flagged :
  assert property (@(posedge clk) disable iff (!rst_n || clear) walk_start |-> walk_may)
  else $error("%m: stage 3 starts a walk that stage 2 did not flag");

  // The end of a head range release is the head first sequence, which a pop would move.
  a_release_not_offered :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      (chan_offer_want & chan_rel_want) == '0)
  else $error("%m: a channel both offers its head and asks its head range released");

endmodule

bind hfh_hold hfh_hold_chk #(
    .CHANNELS(CHANNELS)
) u_hfh_hold_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .clear            (clear),
    .take_valid       (take_valid),
    .take_handle      (dec_handle),
    .hold_hdl_valid   (hold_hdl_valid),
    .hold_hdl_handle  (hold_hdl_handle),
    .list_push        (u_handles.list_push),
    .list_push_handle (u_handles.list_push_handle),
    .handles_free     (handles_free),
    .free_valid       (free_valid),
    .free_ready       (free_ready),
    .free_handle      (free_handle),
    .hold_cand_valid  (hold_cand_valid),
    .hold_cand_ready  (hold_cand_ready),
    .hold_cand_release(hold_cand_release),
    .hold_cand_channel(hold_cand_channel),
    .hold_cand_handle (hold_cand_handle),
    .hold_cand_seq    (hold_cand_seq),
    .arb_grant_valid  (arb_grant_valid),
    .rng_valid        (rng_valid),
    .rng_kind         (rng_kind),
    .rng_channel      (rng_channel),
    .rng_slot         (rng_slot),
    .rng_first        (rng_first),
    .rng_end          (rng_end),
    .chan_top         (u_chan.u_segs.top_q),
    .hold_dec_valid   (hold_dec_valid),
    .hold_chk_valid   (hold_chk_valid),
    .st_rel_valid     (st_rel_valid),
    .st_rel_ready     (st_rel_ready),
    .st_rel_handle    (st_rel_handle),
    .slot_live        (u_slots.live_q),
    .slot_handle      (u_slots.handle_q),
    .slot_kind        (u_slots.kind_q),
    .slot_res         (u_slots.res_q),
    .slot_admit       (u_slots.admit_q),
    .arb_dec_valid    (arb_dec_valid),
    .arb_dec_action   (arb_dec_action),
    .arb_dec_channel  (arb_dec_channel),
    .arb_dec_flags    (arb_dec_flags),
    .hold_cand_good   (hold_cand_good),
    .hold_cand_start  (hold_cand_start),
    .seg_any          (u_chan.seg_any),
    .hold_chan_busy   (hold_chan_busy),
    .session_promote_valid(u_place.session_promote_valid),
    .session_walk_channel(u_place.u_session.walk_chan_q),
    .session_started  (u_place.session_started),
    .session_list_valid(u_place.u_session.list_valid_q),
    .session_list_head(u_place.u_session.list_head_q),
    .session_offer_valid(u_place.session_offer_valid),
    .session_offer_handle(u_place.session_offer_data[u_place.PQ_W-1-:10]),
    .session_offer_channel(u_place.u_session.chan_q),
    .slot_place_valid (slot_place_valid),
    .slot_place_ready (slot_place_ready),
    .slot_place_new   (slot_place_new),
    .slot_place_after (slot_place_after),
    .slot_place_channel(slot_place_channel),
    .slot_place_shadow(slot_place_shadow),
    .slot_place_session(u_place.slot_place_session),
    .admit_push       (u_slots.queue_push),
    .admit_full       (u_slots.u_requests.queue_full),
    .admit_withhold   (admit_withhold),
    .hdl_ready        (hdl_ready),
    .chan_busy        (busy),
    .chan_lock        (lock),
    .pop_valid        (pop_valid),
    .pop_channel      (pop_channel),
    .bounds_we        (u_chan.u_segs.u_bounds.we),
    .bounds_waddr     (u_chan.u_segs.u_bounds.waddr),
    .bounds_re        (u_chan.u_segs.u_bounds.re),
    .bounds_raddr     (u_chan.u_segs.u_bounds.raddr),
    .park_we          (u_chan.u_park.we),
    .park_waddr       (u_chan.u_park.waddr),
    .park_re          (u_chan.u_park.re),
    .park_raddr       (u_chan.u_park.raddr),
    .park_new         (u_chan.c3_fire && u_chan.u_parked.insert),
    .park_had         (u_chan.c3_park_count == u_chan.P_FULL),
    .park_place       (u_chan.c3_fire && u_chan.c3_park_place),
    .park_prefix      ((u_chan.u_parked.below & (u_chan.u_parked.below + 1'b1)) == '0),
    .walk_start       (u_chan.c3_valid_q && u_chan.c3_walk),
    .walk_may         (u_chan.c3_walk_may_q),
    .chan_offer_want  (offer_want),
    .chan_rel_want    (rel_want),
    .hold_shadow_lost_valid(hold_shadow_lost_valid),
    .hold_shadow_lost_handle(hold_shadow_lost_handle)
);
