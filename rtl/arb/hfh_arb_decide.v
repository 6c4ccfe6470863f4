// Stage 1 of the arbiter: decides the cycle's headers in line order on corrected channel state.

module hfh_arb_decide (
    hdr_live,
    hdr_kind,
    hdr_channel,
    hdr_seq,
    hdr_end,
    hdr_own,
    hdr_own_bad,
    hdr_same_session,
    hdr_unmatched,
    hdr_fix,
    fwd_ge_seq,
    fwd_ge_end,
    fwd_offset,
    fwd_expect,
    restore_ge_seq,
    restore_ge_end,
    restore_offset,
    restore_expect,
    pair_ge_seq,
    pair_ge_end,
    pair_offset,
    st_valid,
    st_gap,
    st_cur,
    st_prev,
    st_prev_ok,
    st_busy,
    st_lane,
    st_resetting,
    st_slot_eq,
    rec_valid,
    rec_channel,
    rec_first,
    rec_switch,
    rec_prev_slot,
    rec_prev_ok,
    rec_gap,
    fc_hit,
    fc_bad,
    direct,
    first,
    new_session,
    in_order,
    gap_direct,
    advance,
    commit,
    set_record,
    duplicate,
    old_session,
    hold_drop,
    reset_drop,
    unmatched,
    heartbeat,
    end_of_session,
    source,
    expect_before,
    out_seq,
    out_skip,
    out_flags,
    new_slot,
    save_prev_slot,
    save_prev_ok,
    save_gap,
    cancel_first
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hfh_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SRC_W = 3;
  localparam [SRC_W-1:0] SRC_FWD = 3'd0;  // E after the previous cycle's writes
  localparam [SRC_W-1:0] SRC_RESTORE = 3'd1;  // restore value of the channel's pending winner
  localparam [SRC_W-1:0] SRC_HDR = 3'd2;  // end of same-cycle header 0, 1, 2 from here
  localparam SLOT_W = 2;
  localparam PAIRS = HFH_LINES - 1;

  input wire [HFH_LINES-1:0] hdr_live;  // valid and not quiesced
  input wire [HFH_LINES*HFH_KIND_W-1:0] hdr_kind;
  input wire [HFH_LINES*HFH_CH_W-1:0] hdr_channel;
  input wire [HFH_LINES*HFH_SEQ_W-1:0] hdr_seq;
  input wire [HFH_LINES*HFH_SEQ_W-1:0] hdr_end;
  input wire [HFH_LINES-1:0] hdr_own;  // own frame check in the same cycle
  input wire [HFH_LINES-1:0] hdr_own_bad;
  input wire [HFH_LINES*PAIRS-1:0] hdr_same_session;  // [i*3+k] session of i equals that of k
  input wire [HFH_LINES-1:0] hdr_unmatched;  // recovery-line data with no request open
  input wire hdr_fix;  // slot 0 holds a rebuilt packet for the fix lane
  input wire [HFH_LINES-1:0] fwd_ge_seq;
  input wire [HFH_LINES-1:0] fwd_ge_end;
  input wire [HFH_LINES*HFH_SKIP_W-1:0] fwd_offset;
  input wire [HFH_LINES*HFH_SEQ_W-1:0] fwd_expect;
  input wire [HFH_LINES-1:0] restore_ge_seq;
  input wire [HFH_LINES-1:0] restore_ge_end;
  input wire [HFH_LINES*HFH_SKIP_W-1:0] restore_offset;
  input wire [HFH_LINES*HFH_SEQ_W-1:0] restore_expect;
  input wire [HFH_LINES*PAIRS-1:0] pair_ge_seq;  // [i*3+k] end of header k against header i
  input wire [HFH_LINES*PAIRS-1:0] pair_ge_end;
  input wire [HFH_LINES*PAIRS*HFH_SKIP_W-1:0] pair_offset;
  input wire [HFH_LINES-1:0] st_valid;
  input wire [HFH_LINES-1:0] st_gap;
  input wire [HFH_LINES*SLOT_W-1:0] st_cur;
  input wire [HFH_LINES*SLOT_W-1:0] st_prev;
  input wire [HFH_LINES-1:0] st_prev_ok;
  input wire [HFH_LINES-1:0] st_busy;  // packets of the channel in the lanes
  input wire [HFH_LINES*HFH_LANE_W-1:0] st_lane;
  input wire [HFH_LINES-1:0] st_resetting;
  input wire [HFH_LINES*3-1:0] st_slot_eq;  // header session equals stored slot j
  input wire [HFH_LINES-1:0] rec_valid;
  input wire [HFH_LINES*HFH_CH_W-1:0] rec_channel;
  input wire [HFH_LINES-1:0] rec_first;
  input wire [HFH_LINES-1:0] rec_switch;
  input wire [HFH_LINES*SLOT_W-1:0] rec_prev_slot;
  input wire [HFH_LINES-1:0] rec_prev_ok;
  input wire [HFH_LINES-1:0] rec_gap;
  input wire [HFH_LINES-1:0] fc_hit;
  input wire [HFH_LINES-1:0] fc_bad;
  output reg [HFH_LINES-1:0] direct;
  output reg [HFH_LINES-1:0] first;
  output reg [HFH_LINES-1:0] new_session;
  output reg [HFH_LINES-1:0] in_order;
  output reg [HFH_LINES-1:0] gap_direct;
  output reg [HFH_LINES-1:0] advance;  // heartbeat moves E
  output reg [HFH_LINES-1:0] commit;  // state change that stands after the own check
  output reg [HFH_LINES-1:0] set_record;
  output reg [HFH_LINES-1:0] duplicate;
  output reg [HFH_LINES-1:0] old_session;
  output reg [HFH_LINES-1:0] hold_drop;
  output reg [HFH_LINES-1:0] reset_drop;
  output reg [HFH_LINES-1:0] unmatched;
  output reg [HFH_LINES-1:0] heartbeat;
  output reg [HFH_LINES-1:0] end_of_session;
  output reg [HFH_LINES*SRC_W-1:0] source;
  output reg [HFH_LINES*HFH_SEQ_W-1:0] expect_before;
  output reg [HFH_LINES*HFH_SEQ_W-1:0] out_seq;
  output reg [HFH_LINES*HFH_SKIP_W-1:0] out_skip;
  output reg [HFH_LINES*3-1:0] out_flags;
  output reg [HFH_LINES*SLOT_W-1:0] new_slot;
  output reg [HFH_LINES*SLOT_W-1:0] save_prev_slot;
  output reg [HFH_LINES-1:0] save_prev_ok;
  output reg [HFH_LINES-1:0] save_gap;
  output reg [HFH_LINES*HFH_SEQ_W-1:0] cancel_first;

  integer i;
  integer k;
  integer l;
  integer j;
  reg [HFH_CH_W-1:0] channel;
  reg w_valid;
  reg w_gap;
  reg w_prev_ok;
  reg w_busy;
  reg w_pending;
  reg [SLOT_W-1:0] w_cur;
  reg [SLOT_W-1:0] w_prev;
  reg [HFH_LANE_W-1:0] w_lane;
  reg [SRC_W-1:0] w_source;
  reg [8:0] w_slot_source;  // per slot 0 stored, k+1 written by header k
  reg [2:0] slot_eq;
  reg [2:0] slot_source;
  reg eq_cur;
  reg eq_prev;
  reg record_free;
  reg is_fix;
  reg [HFH_LANE_W-1:0] own_lane;
  reg can_direct;
  reg ge_seq;
  reg ge_end;
  reg [HFH_SKIP_W-1:0] offset;
  reg [HFH_SEQ_W-1:0] e_before;
  reg [SLOT_W-1:0] free_slot;
  reg is_data;
  reg is_beat;
  reg active;
  integer pair;

  always @* begin
    direct = {HFH_LINES{1'b0}};
    first = {HFH_LINES{1'b0}};
    new_session = {HFH_LINES{1'b0}};
    in_order = {HFH_LINES{1'b0}};
    gap_direct = {HFH_LINES{1'b0}};
    advance = {HFH_LINES{1'b0}};
    commit = {HFH_LINES{1'b0}};
    set_record = {HFH_LINES{1'b0}};
    duplicate = {HFH_LINES{1'b0}};
    old_session = {HFH_LINES{1'b0}};
    hold_drop = {HFH_LINES{1'b0}};
    reset_drop = {HFH_LINES{1'b0}};
    unmatched = {HFH_LINES{1'b0}};
    heartbeat = {HFH_LINES{1'b0}};
    end_of_session = {HFH_LINES{1'b0}};
    source = {(HFH_LINES * SRC_W) {1'b0}};
    expect_before = {(HFH_LINES * HFH_SEQ_W) {1'b0}};
    out_seq = {(HFH_LINES * HFH_SEQ_W) {1'b0}};
    out_skip = {(HFH_LINES * HFH_SKIP_W) {1'b0}};
    out_flags = {(HFH_LINES * 3) {1'b0}};
    new_slot = {(HFH_LINES * SLOT_W) {1'b0}};
    save_prev_slot = {(HFH_LINES * SLOT_W) {1'b0}};
    save_prev_ok = {HFH_LINES{1'b0}};
    save_gap = {HFH_LINES{1'b0}};
    cancel_first = {(HFH_LINES * HFH_SEQ_W) {1'b0}};
    channel = {HFH_CH_W{1'b0}};
    w_valid = 1'b0;
    w_gap = 1'b0;
    w_prev_ok = 1'b0;
    w_busy = 1'b0;
    w_pending = 1'b0;
    w_cur = 2'd0;
    w_prev = 2'd0;
    w_lane = {HFH_LANE_W{1'b0}};
    w_source = SRC_FWD;
    w_slot_source = 9'd0;
    slot_eq = 3'd0;
    slot_source = 3'd0;
    eq_cur = 1'b0;
    eq_prev = 1'b0;
    record_free = 1'b0;
    is_fix = 1'b0;
    own_lane = {HFH_LANE_W{1'b0}};
    can_direct = 1'b0;
    ge_seq = 1'b0;
    ge_end = 1'b0;
    offset = {HFH_SKIP_W{1'b0}};
    e_before = {HFH_SEQ_W{1'b0}};
    free_slot = 2'd0;
    is_data = 1'b0;
    is_beat = 1'b0;
    active = 1'b0;
    pair = 0;

    for (i = 0; i < HFH_LINES; i = i + 1) begin
      channel = hdr_channel[i*HFH_CH_W+:HFH_CH_W];

      // STORED STATE
      w_valid = st_valid[i];
      w_gap = st_gap[i];
      w_cur = st_cur[i*SLOT_W+:SLOT_W];
      w_prev = st_prev[i*SLOT_W+:SLOT_W];
      w_prev_ok = st_prev_ok[i];
      w_busy = st_busy[i];
      w_lane = st_lane[i*HFH_LANE_W+:HFH_LANE_W];
      w_source = SRC_FWD;
      w_slot_source = 9'd0;
      w_pending = 1'b0;

      // FRAME CHECKS OF THIS CYCLE
      for (l = 0; l < HFH_LINES; l = l + 1) begin
        if (rec_valid[l] && rec_channel[l*HFH_CH_W+:HFH_CH_W] == channel) begin
          if (!fc_hit[l]) begin
            w_pending = 1'b1;
          end else if (fc_bad[l]) begin
            w_gap = rec_gap[l];
            if (rec_first[l]) begin
              w_valid = 1'b0;
            end else begin
              w_source = SRC_RESTORE;
            end
            if (rec_switch[l]) begin
              w_cur = w_prev;
              w_prev = rec_prev_slot[l*SLOT_W+:SLOT_W];
              w_prev_ok = rec_prev_ok[l];
            end
          end
        end
      end

      // EARLIER HEADERS OF THIS CYCLE
      for (k = 0; k < i; k = k + 1) begin
        if (hdr_channel[k*HFH_CH_W+:HFH_CH_W] == channel) begin
          if (commit[k]) begin
            w_source = SRC_HDR + k[SRC_W-1:0];
            w_gap = advance[k];
            if (first[k]) begin
              w_valid = 1'b1;
              w_slot_source[2:0] = k[2:0] + 3'd1;
              w_cur = 2'd0;
              w_prev = 2'd0;
              w_prev_ok = 1'b0;
            end
            if (new_session[k]) begin
              w_slot_source[new_slot[k*SLOT_W+:SLOT_W]*3+:3] = k[2:0] + 3'd1;
              w_prev = w_cur;
              w_cur = new_slot[k*SLOT_W+:SLOT_W];
              w_prev_ok = 1'b1;
            end
          end
          if (set_record[k]) begin
            w_pending = 1'b1;
          end
          if (direct[k]) begin
            w_busy = 1'b1;
            w_lane = k[HFH_LANE_W-1:0];
          end
        end
      end

      // SESSION MATCH
      for (j = 0; j < 3; j = j + 1) begin
        slot_source = w_slot_source[j*3+:3];
        slot_eq[j]  = st_slot_eq[i*3+j];
        for (pair = 0; pair < PAIRS; pair = pair + 1) begin
          if (slot_source == pair[2:0] + 3'd1) begin
            slot_eq[j] = hdr_same_session[i*PAIRS+pair];
          end
        end
      end
      eq_cur  = (w_cur == 2'd3) ? 1'b0 : slot_eq[w_cur];
      eq_prev = w_prev_ok && (w_prev != 2'd3) && slot_eq[w_prev];

      // SEQUENCE MATCH
      if (w_source == SRC_FWD) begin
        ge_seq   = fwd_ge_seq[i];
        ge_end   = fwd_ge_end[i];
        offset   = fwd_offset[i*HFH_SKIP_W+:HFH_SKIP_W];
        e_before = fwd_expect[i*HFH_SEQ_W+:HFH_SEQ_W];
      end else if (w_source == SRC_RESTORE) begin
        ge_seq   = restore_ge_seq[i];
        ge_end   = restore_ge_end[i];
        offset   = restore_offset[i*HFH_SKIP_W+:HFH_SKIP_W];
        e_before = restore_expect[i*HFH_SEQ_W+:HFH_SEQ_W];
      end
      for (pair = 0; pair < PAIRS; pair = pair + 1) begin
        if (w_source == SRC_HDR + pair[SRC_W-1:0]) begin
          ge_seq   = pair_ge_seq[i*PAIRS+pair];
          ge_end   = pair_ge_end[i*PAIRS+pair];
          offset   = pair_offset[(i*PAIRS+pair)*HFH_SKIP_W+:HFH_SKIP_W];
          e_before = hdr_end[pair*HFH_SEQ_W+:HFH_SEQ_W];
        end
      end

      if (w_cur != 2'd0 && !(w_prev_ok && w_prev == 2'd0)) begin
        free_slot = 2'd0;
      end else if (w_cur != 2'd1 && !(w_prev_ok && w_prev == 2'd1)) begin
        free_slot = 2'd1;
      end else begin
        free_slot = 2'd2;
      end

      // DECISION
      is_data = hdr_kind[i*HFH_KIND_W+:HFH_KIND_W] == HFH_KIND_DATA;
      is_beat = hdr_kind[i*HFH_KIND_W+:HFH_KIND_W] == HFH_KIND_HEARTBEAT ||
          hdr_kind[i*HFH_KIND_W+:HFH_KIND_W] == HFH_KIND_EOS;
      active = hdr_live[i] && !st_resetting[i];
      // A rebuilt packet goes to the fix lane and needs no record, because its check is good.
      is_fix = hdr_fix && i == 0;
      own_lane = is_fix ? HFH_LANE_FIX : i[HFH_LANE_W-1:0];
      record_free = is_fix || !rec_valid[i] || fc_hit[i];
      can_direct = !w_pending && !(w_busy && w_lane != own_lane) && record_free;

      reset_drop[i] = hdr_live[i] && st_resetting[i] && (is_data || is_beat);

      // A reply that no request asked for is discarded before any sequence rule.
      unmatched[i] = active && is_data && hdr_unmatched[i];

      if (active && is_data && !hdr_unmatched[i]) begin
        if (w_valid && eq_prev) begin
          old_session[i] = 1'b1;
        end else if (!w_valid) begin
          first[i] = can_direct;
          hold_drop[i] = !can_direct;
        end else if (!eq_cur) begin
          new_session[i] = can_direct;
          hold_drop[i]   = !can_direct;
        end else if (ge_end) begin
          duplicate[i] = 1'b1;
        end else if (ge_seq) begin
          in_order[i]  = can_direct;
          hold_drop[i] = !can_direct;
        end else begin
          gap_direct[i] = can_direct;
          hold_drop[i]  = !can_direct;
        end
      end

      if (active && is_beat) begin
        heartbeat[i] = hdr_kind[i*HFH_KIND_W+:HFH_KIND_W] == HFH_KIND_HEARTBEAT;
        end_of_session[i] = hdr_kind[i*HFH_KIND_W+:HFH_KIND_W] == HFH_KIND_EOS;
        advance[i] = w_valid && eq_cur && !eq_prev && !ge_seq && !w_pending && record_free;
      end

      direct[i] = first[i] || new_session[i] || in_order[i] || gap_direct[i];
      commit[i] = (direct[i] || advance[i]) && !(hdr_own[i] && hdr_own_bad[i]);
      set_record[i] = (direct[i] || advance[i]) && !hdr_own[i] && !is_fix;

      // OUTPUTS
      source[i*SRC_W+:SRC_W] = w_source;
      expect_before[i*HFH_SEQ_W+:HFH_SEQ_W] = e_before;
      out_seq[i*HFH_SEQ_W+:HFH_SEQ_W] = in_order[i] ? e_before : hdr_seq[i*HFH_SEQ_W+:HFH_SEQ_W];
      out_skip[i*HFH_SKIP_W+:HFH_SKIP_W] = in_order[i] ? offset : {HFH_SKIP_W{1'b0}};
      out_flags[i*3+2] = (i[HFH_LINE_W-1:0] == HFH_LINE_REC) || is_fix;
      out_flags[i*3+1] = first[i] || new_session[i];
      out_flags[i*3+0] = gap_direct[i] || (in_order[i] && w_gap);
      new_slot[i*SLOT_W+:SLOT_W] = new_session[i] ? free_slot : 2'd0;
      save_prev_slot[i*SLOT_W+:SLOT_W] = w_prev;
      save_prev_ok[i] = w_prev_ok;
      save_gap[i] = w_gap;
      cancel_first[i*HFH_SEQ_W+:HFH_SEQ_W] = (first[i] || new_session[i]) ?
          hdr_seq[i*HFH_SEQ_W+:HFH_SEQ_W] : e_before;
    end
  end

endmodule
