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
    hdr_cand,
    hdr_keep_ok,
    hdr_handle,
    hdr_hold_near,
    cand_release,
    cand_good,
    cand_empty,
    cand_start,
    cand_open,
    cand_index,
    cand_recovered,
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
    st_phase,
    st_wait,
    st_busy,
    st_lane,
    st_resetting,
    st_full,
    st_slot_eq,
    rec_valid,
    rec_channel,
    rec_handle,
    rec_deliver,
    rec_hold,
    rec_first,
    rec_gap,
    fc_hit,
    fc_bad,
    new_commit,
    new_drop,
    new_open,
    kept_channel,
    direct,
    first,
    in_order,
    held,
    held_new,
    held_empty,
    shadow,
    winner,
    winner_line,
    advance,
    commit,
    set_record,
    cand_record,
    cand_grant,
    wait_start,
    switched,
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
    save_gap,
    cancel_first,
    sess_set,
    sess_cur,
    sess_prev,
    sess_prev_ok,
    sess_phase,
    sess_wait
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hfh_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam L = HFH_LINES;
  localparam H_W = HFH_HANDLE_W;
  localparam SRC_W = 3;
  localparam [SRC_W-1:0] SRC_FWD = 3'd0;  // E after the previous cycle's writes
  localparam [SRC_W-1:0] SRC_RESTORE = 3'd1;  // restore value of the channel's pending winner
  localparam [SRC_W-1:0] SRC_HDR = 3'd2;  // end of same-cycle header 0, 1, 2 from here
  localparam SLOT_W = 2;
  localparam PAIRS = HFH_LINES - 1;

  // SESSION PHASES
  localparam PH_W = 2;
  localparam [PH_W-1:0] PH_NORMAL = 2'd0;
  localparam [PH_W-1:0] PH_WAIT = 2'd1;  // a new session is held in the spare slot
  localparam [PH_W-1:0] PH_DRAIN = 2'd2;  // switched, E still counts the old session

  input wire [L-1:0] hdr_live;  // valid and not quiesced
  input wire [L*HFH_KIND_W-1:0] hdr_kind;
  input wire [L*HFH_CH_W-1:0] hdr_channel;
  input wire [L*HFH_SEQ_W-1:0] hdr_seq;
  input wire [L*HFH_SEQ_W-1:0] hdr_end;
  input wire [L-1:0] hdr_own;  // own frame check in the same cycle
  input wire [L-1:0] hdr_own_bad;
  input wire [L*PAIRS-1:0] hdr_same_session;  // [i*3+k] session of i equals that of k
  input wire [L-1:0] hdr_unmatched;  // recovery-line data with no request open
  input wire hdr_fix;  // slot 0 holds a rebuilt packet for the fix lane
  input wire hdr_cand;  // slot 0 holds a hold candidate for the hold lane
  input wire [L-1:0] hdr_keep_ok;  // a handle is ready and the source register is free
  input wire [L*H_W-1:0] hdr_handle;  // handle that slot i's packet takes
  input wire [L-1:0] hdr_hold_near;  // hold keeps a packet of the channel, or one leaves stage 2
  input wire cand_release;  // the candidate releases the range that ends at its s
  input wire cand_good;
  input wire cand_empty;  // no messages: a held heartbeat or end of session
  input wire cand_start;  // first packet of a switched session
  input wire cand_open;  // its check is open on its line, whose record is free
  input wire [HFH_CNT_W-1:0] cand_index;
  input wire cand_recovered;
  input wire [L-1:0] fwd_ge_seq;
  input wire [L-1:0] fwd_ge_end;
  input wire [L*HFH_SKIP_W-1:0] fwd_offset;
  input wire [L*HFH_SEQ_W-1:0] fwd_expect;
  input wire [L-1:0] restore_ge_seq;
  input wire [L-1:0] restore_ge_end;
  input wire [L*HFH_SKIP_W-1:0] restore_offset;
  input wire [L*HFH_SEQ_W-1:0] restore_expect;
  input wire [L*PAIRS-1:0] pair_ge_seq;  // [i*3+k] end of header k against header i
  input wire [L*PAIRS-1:0] pair_ge_end;
  input wire [L*PAIRS*HFH_SKIP_W-1:0] pair_offset;
  input wire [L-1:0] st_valid;
  input wire [L-1:0] st_gap;
  input wire [L*SLOT_W-1:0] st_cur;
  input wire [L*SLOT_W-1:0] st_prev;
  input wire [L-1:0] st_prev_ok;
  input wire [L*PH_W-1:0] st_phase;
  input wire [L*SLOT_W-1:0] st_wait;
  input wire [L-1:0] st_busy;  // packets of the channel in the lanes
  input wire [L*HFH_LANE_W-1:0] st_lane;
  input wire [L-1:0] st_resetting;
  input wire [L-1:0] st_full;  // packets in the lanes at the count's limit
  input wire [L*3-1:0] st_slot_eq;  // header session equals stored slot j
  input wire [L-1:0] rec_valid;
  input wire [L*HFH_CH_W-1:0] rec_channel;
  input wire [L*H_W-1:0] rec_handle;
  input wire [L-1:0] rec_deliver;
  input wire [L-1:0] rec_hold;
  input wire [L-1:0] rec_first;
  input wire [L-1:0] rec_gap;
  input wire [L-1:0] fc_hit;
  input wire [L-1:0] fc_bad;
  input wire [L-1:0] new_commit;  // good check of line l's new-session packet
  input wire [L-1:0] new_drop;  // the channel's last open new-session packet failed
  input wire [L-1:0] new_open;  // line l keeps an open new-session packet after this cycle
  input wire [L*HFH_CH_W-1:0] kept_channel;
  output reg [L-1:0] direct;
  output reg [L-1:0] first;
  output reg [L-1:0] in_order;
  output reg [L-1:0] held;
  output reg [L-1:0] held_new;  // held packet of a new session
  output reg [L-1:0] held_empty;  // held heartbeat or end of session, count 0
  output reg [L-1:0] shadow;
  output reg [L*H_W-1:0] winner;
  output reg [L*HFH_LINE_W-1:0] winner_line;
  output reg [L-1:0] advance;  // heartbeat, release or empty offer moves E
  output reg [L-1:0] commit;  // state change that stands after the own check
  output reg [L-1:0] set_record;
  output reg cand_record;  // the candidate becomes the pending winner on its line's record
  output reg cand_grant;  // the candidate is answered direct
  output reg [L-1:0] wait_start;  // the header's session is written to the spare slot
  output reg [L-1:0] switched;  // a new session is held, counted as a switch
  output reg [L-1:0] duplicate;
  output reg [L-1:0] old_session;
  output reg [L-1:0] hold_drop;
  output reg [L-1:0] reset_drop;
  output reg [L-1:0] unmatched;
  output reg [L-1:0] heartbeat;
  output reg [L-1:0] end_of_session;
  output reg [L*SRC_W-1:0] source;
  output reg [L*HFH_SEQ_W-1:0] expect_before;
  output reg [L*HFH_SEQ_W-1:0] out_seq;
  output reg [L*HFH_SKIP_W-1:0] out_skip;
  output reg [L*3-1:0] out_flags;
  output reg [L-1:0] save_gap;
  output reg [L*HFH_SEQ_W-1:0] cancel_first;
  output reg [L-1:0] sess_set;  // the header writes the session fields below
  output reg [L*SLOT_W-1:0] sess_cur;
  output reg [L*SLOT_W-1:0] sess_prev;
  output reg [L-1:0] sess_prev_ok;
  output reg [L*PH_W-1:0] sess_phase;
  output reg [L*SLOT_W-1:0] sess_wait;

  integer i;
  integer k;
  integer l;
  integer j;
  integer pair;
  reg [HFH_CH_W-1:0] channel;
  reg w_valid;
  reg w_gap;
  reg w_prev_ok;
  reg w_busy;
  reg w_pending;
  reg w_near;  // a packet of the channel is held in stage 1 or later
  reg w_new_open;
  reg [SLOT_W-1:0] w_cur;
  reg [SLOT_W-1:0] w_prev;
  reg [SLOT_W-1:0] w_wait;
  reg [PH_W-1:0] w_phase;
  reg [HFH_LANE_W-1:0] w_lane;
  reg [SRC_W-1:0] w_source;
  reg [8:0] w_slot_source;  // per slot 0 stored, k+1 written by header k
  reg w_win_data;  // the pending winner is a data packet with a handle
  reg w_win_first;
  reg [H_W-1:0] w_win_handle;
  reg [HFH_LINE_W-1:0] w_win_line;
  reg [SRC_W-1:0] w_win_source;  // compare source of the winner's d
  reg fc_commit;
  reg fc_drop;
  reg [2:0] slot_eq;
  reg [2:0] slot_source;
  reg eq_cur;
  reg eq_prev;
  reg eq_wait;
  reg record_free;
  reg is_fix;
  reg is_cand;
  reg keep_ok;
  reg own_good;
  reg own_fail;
  reg [HFH_LANE_W-1:0] own_lane;
  reg can_direct;
  reg ge_seq;
  reg ge_end;
  reg d_ge_end;  // the pending winner's d is at or after s + c
  reg overlap;
  reg started;
  reg [HFH_SKIP_W-1:0] offset;
  reg [HFH_SEQ_W-1:0] e_before;
  reg [SLOT_W-1:0] free_slot;
  reg is_data;
  reg is_beat;
  reg active;

  always @* begin
    direct = {L{1'b0}};
    first = {L{1'b0}};
    in_order = {L{1'b0}};
    held = {L{1'b0}};
    held_new = {L{1'b0}};
    held_empty = {L{1'b0}};
    shadow = {L{1'b0}};
    winner = {(L * H_W) {1'b0}};
    winner_line = {(L * HFH_LINE_W) {1'b0}};
    advance = {L{1'b0}};
    commit = {L{1'b0}};
    set_record = {L{1'b0}};
    cand_record = 1'b0;
    cand_grant = 1'b0;
    wait_start = {L{1'b0}};
    switched = {L{1'b0}};
    duplicate = {L{1'b0}};
    old_session = {L{1'b0}};
    hold_drop = {L{1'b0}};
    reset_drop = {L{1'b0}};
    unmatched = {L{1'b0}};
    heartbeat = {L{1'b0}};
    end_of_session = {L{1'b0}};
    source = {(L * SRC_W) {1'b0}};
    expect_before = {(L * HFH_SEQ_W) {1'b0}};
    out_seq = {(L * HFH_SEQ_W) {1'b0}};
    out_skip = {(L * HFH_SKIP_W) {1'b0}};
    out_flags = {(L * 3) {1'b0}};
    save_gap = {L{1'b0}};
    cancel_first = {(L * HFH_SEQ_W) {1'b0}};
    sess_set = {L{1'b0}};
    sess_cur = {(L * SLOT_W) {1'b0}};
    sess_prev = {(L * SLOT_W) {1'b0}};
    sess_prev_ok = {L{1'b0}};
    sess_phase = {(L * PH_W) {1'b0}};
    sess_wait = {(L * SLOT_W) {1'b0}};
    channel = {HFH_CH_W{1'b0}};
    w_valid = 1'b0;
    w_gap = 1'b0;
    w_prev_ok = 1'b0;
    w_busy = 1'b0;
    w_pending = 1'b0;
    w_near = 1'b0;
    w_new_open = 1'b0;
    w_cur = 2'd0;
    w_prev = 2'd0;
    w_wait = 2'd0;
    w_phase = PH_NORMAL;
    w_lane = {HFH_LANE_W{1'b0}};
    w_source = SRC_FWD;
    w_slot_source = 9'd0;
    w_win_data = 1'b0;
    w_win_first = 1'b0;
    w_win_handle = {H_W{1'b0}};
    w_win_line = {HFH_LINE_W{1'b0}};
    w_win_source = SRC_RESTORE;
    fc_commit = 1'b0;
    fc_drop = 1'b0;
    slot_eq = 3'd0;
    slot_source = 3'd0;
    eq_cur = 1'b0;
    eq_prev = 1'b0;
    eq_wait = 1'b0;
    record_free = 1'b0;
    is_fix = 1'b0;
    is_cand = 1'b0;
    keep_ok = 1'b0;
    own_good = 1'b0;
    own_fail = 1'b0;
    own_lane = {HFH_LANE_W{1'b0}};
    can_direct = 1'b0;
    ge_seq = 1'b0;
    ge_end = 1'b0;
    d_ge_end = 1'b0;
    overlap = 1'b0;
    started = 1'b0;
    offset = {HFH_SKIP_W{1'b0}};
    e_before = {HFH_SEQ_W{1'b0}};
    free_slot = 2'd0;
    is_data = 1'b0;
    is_beat = 1'b0;
    active = 1'b0;
    pair = 0;

    for (i = 0; i < L; i = i + 1) begin
      channel = hdr_channel[i*HFH_CH_W+:HFH_CH_W];

      // STORED STATE
      w_valid = st_valid[i];
      w_gap = st_gap[i];
      w_cur = st_cur[i*SLOT_W+:SLOT_W];
      w_prev = st_prev[i*SLOT_W+:SLOT_W];
      w_prev_ok = st_prev_ok[i];
      w_phase = st_phase[i*PH_W+:PH_W];
      w_wait = st_wait[i*SLOT_W+:SLOT_W];
      w_busy = st_busy[i];
      w_lane = st_lane[i*HFH_LANE_W+:HFH_LANE_W];
      w_near = hdr_hold_near[i];
      w_source = SRC_FWD;
      w_slot_source = 9'd0;
      w_pending = 1'b0;
      w_win_data = 1'b0;
      w_win_first = 1'b0;
      w_win_handle = {H_W{1'b0}};
      w_win_line = {HFH_LINE_W{1'b0}};
      w_win_source = SRC_RESTORE;
      w_new_open = 1'b0;
      fc_commit = 1'b0;
      fc_drop = 1'b0;

      // FRAME CHECKS OF THIS CYCLE
      for (l = 0; l < L; l = l + 1) begin
        if (rec_valid[l] && rec_channel[l*HFH_CH_W+:HFH_CH_W] == channel) begin
          if (!fc_hit[l]) begin
            w_pending = 1'b1;
            w_win_data = rec_deliver[l] || rec_hold[l];
            w_win_first = rec_first[l];
            w_win_handle = rec_handle[l*H_W+:H_W];
            w_win_line = l[HFH_LINE_W-1:0];
          end else if (fc_bad[l]) begin
            w_gap = rec_gap[l];
            if (rec_first[l]) begin
              w_valid = 1'b0;
            end else begin
              w_source = SRC_RESTORE;
            end
          end
        end
        if (kept_channel[l*HFH_CH_W+:HFH_CH_W] == channel) begin
          fc_commit = fc_commit || new_commit[l];
          fc_drop = fc_drop || new_drop[l];
          w_new_open = w_new_open || new_open[l];
        end
      end

      // A good check of a held new-session packet switches the session, and the failure of
      // the last one drops the waiting session.
      if (w_phase == PH_WAIT && fc_commit) begin
        w_prev = w_cur;
        w_cur = w_wait;
        w_prev_ok = 1'b1;
        w_phase = PH_DRAIN;
      end else if (w_phase == PH_WAIT && fc_drop) begin
        w_phase = PH_NORMAL;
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
            end
          end
          if (wait_start[k]) begin
            w_slot_source[sess_wait[k*SLOT_W+:SLOT_W]*3+:3] = k[2:0] + 3'd1;
          end
          if (sess_set[k]) begin
            w_cur = sess_cur[k*SLOT_W+:SLOT_W];
            w_prev = sess_prev[k*SLOT_W+:SLOT_W];
            w_prev_ok = sess_prev_ok[k];
            w_phase = sess_phase[k*PH_W+:PH_W];
            w_wait = sess_wait[k*SLOT_W+:SLOT_W];
          end
          if (held_new[k] && !hdr_own[k]) begin
            w_new_open = 1'b1;
          end
          if (held[k] && !held_new[k]) begin
            w_near = 1'b1;
          end
          if (set_record[k]) begin
            w_pending = 1'b1;
            w_win_data = direct[k];
            w_win_first = first[k];
            w_win_handle = hdr_handle[k*H_W+:H_W];
            w_win_line = k[HFH_LINE_W-1:0];
            w_win_source = source[k*SRC_W+:SRC_W];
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
      eq_wait = w_phase == PH_WAIT && (w_wait != 2'd3) && slot_eq[w_wait];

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

      // The winner's d is the E its header was decided on, so the compare comes from the
      // same source.
      d_ge_end = restore_ge_end[i];
      if (w_win_source == SRC_FWD) begin
        d_ge_end = fwd_ge_end[i];
      end
      for (pair = 0; pair < PAIRS; pair = pair + 1) begin
        if (w_win_source == SRC_HDR + pair[SRC_W-1:0]) begin
          d_ge_end = pair_ge_end[i*PAIRS+pair];
        end
      end
      overlap = w_pending && w_win_data && !w_win_first && !d_ge_end;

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
      is_cand = hdr_cand && i == 0;
      own_lane = is_cand ? HFH_LANE_HOLD : is_fix ? HFH_LANE_FIX : i[HFH_LANE_W-1:0];
      if (is_cand) begin
        record_free = cand_good || cand_open;
      end else begin
        record_free = is_fix || !rec_valid[i] || fc_hit[i];
      end
      can_direct = !w_pending && !(w_busy && w_lane != own_lane) && record_free && !st_full[i];
      keep_ok = hdr_keep_ok[i];
      own_good = is_fix || (hdr_own[i] && !hdr_own_bad[i]);
      own_fail = hdr_own[i] && hdr_own_bad[i];
      started = 1'b0;

      reset_drop[i] = hdr_live[i] && !is_cand && st_resetting[i] && (is_data || is_beat);

      // A reply that no request asked for is discarded before any sequence rule.
      unmatched[i] = active && is_data && hdr_unmatched[i];

      if (active && is_cand && w_valid) begin
        // Offers and range releases, decided like line headers. An offer without messages
        // moves E like a heartbeat and is then discarded.
        if (cand_start) begin
          started = w_phase == PH_DRAIN && !w_pending && !w_busy;
          held[i] = w_phase == PH_DRAIN && !started;
        end else if (cand_release || cand_empty) begin
          advance[i] = !w_pending && !ge_seq;
          held[i] = w_pending && !ge_seq;
        end else if (ge_end) begin
          shadow[i] = overlap;
          duplicate[i] = !overlap;
        end else if (ge_seq && can_direct) begin
          in_order[i] = 1'b1;
        end else begin
          held[i] = 1'b1;
        end
      end else if (active && is_data && !is_cand && !hdr_unmatched[i]) begin
        if (w_valid && eq_prev) begin
          old_session[i] = 1'b1;
        end else if (!w_valid) begin
          first[i] = can_direct && keep_ok;
          hold_drop[i] = !first[i];
        end else if ((w_phase == PH_DRAIN && !eq_cur) || (w_phase == PH_WAIT && !eq_cur && !eq_wait)) begin
          // A third session while a switch runs.
          old_session[i] = 1'b1;
        end else if (w_phase == PH_DRAIN || !eq_cur) begin
          held_new[i]  = keep_ok;
          hold_drop[i] = !keep_ok;
        end else if (ge_end) begin
          shadow[i] = overlap && keep_ok;
          duplicate[i] = !overlap;
          hold_drop[i] = overlap && !keep_ok;
        end else if (ge_seq && can_direct && keep_ok) begin
          in_order[i] = 1'b1;
        end else begin
          held[i] = keep_ok;
          hold_drop[i] = !keep_ok;
        end
      end

      // A heartbeat beyond E is held without messages while hold keeps packets of the
      // channel, so it cannot move E past them.
      if (active && is_beat) begin
        heartbeat[i] = hdr_kind[i*HFH_KIND_W+:HFH_KIND_W] == HFH_KIND_HEARTBEAT;
        end_of_session[i] = hdr_kind[i*HFH_KIND_W+:HFH_KIND_W] == HFH_KIND_EOS;
        if (w_valid && eq_cur && !eq_prev && w_phase != PH_DRAIN && !ge_seq) begin
          held_empty[i] = w_near && keep_ok;
          advance[i] = !w_near && !w_pending && record_free;
        end
      end

      held[i]   = held[i] || held_new[i] || held_empty[i];
      direct[i] = first[i] || in_order[i] || started;
      commit[i] = (direct[i] || advance[i]) && !own_fail;
      if (is_cand) begin
        cand_record = in_order[i] && !cand_good;
        cand_grant = direct[i] || (cand_release && advance[i]);
        set_record[i] = cand_record;
      end else begin
        set_record[i] = (direct[i] || advance[i]) && !hdr_own[i] && !is_fix;
      end

      // SESSION CHANGES
      // A held new-session packet starts the wait in the spare slot, and one whose check
      // is good (its own check with the header, or a rebuilt packet) switches at once.
      sess_cur[i*SLOT_W+:SLOT_W] = w_cur;
      sess_prev[i*SLOT_W+:SLOT_W] = w_prev;
      sess_prev_ok[i] = w_prev_ok;
      sess_phase[i*PH_W+:PH_W] = w_phase;
      sess_wait[i*SLOT_W+:SLOT_W] = w_wait;
      if (first[i] && commit[i]) begin
        sess_set[i] = 1'b1;
        sess_cur[i*SLOT_W+:SLOT_W] = 2'd0;
        sess_prev[i*SLOT_W+:SLOT_W] = 2'd0;
        sess_prev_ok[i] = 1'b0;
        sess_phase[i*PH_W+:PH_W] = PH_NORMAL;
      end
      if (started && commit[i]) begin
        sess_set[i] = 1'b1;
        sess_phase[i*PH_W+:PH_W] = PH_NORMAL;
      end
      switched[i] = held_new[i] && w_phase == PH_NORMAL;
      if (held_new[i] && w_phase == PH_NORMAL && !own_fail) begin
        wait_start[i] = 1'b1;
        sess_set[i] = 1'b1;
        sess_wait[i*SLOT_W+:SLOT_W] = free_slot;
        sess_phase[i*PH_W+:PH_W] = PH_WAIT;
      end
      if (held_new[i] && w_phase != PH_DRAIN && own_good) begin
        sess_set[i] = 1'b1;
        sess_prev[i*SLOT_W+:SLOT_W] = w_cur;
        sess_cur[i*SLOT_W+:SLOT_W] = (w_phase == PH_NORMAL) ? free_slot : w_wait;
        sess_prev_ok[i] = 1'b1;
        sess_phase[i*PH_W+:PH_W] = PH_DRAIN;
      end
      if (held_new[i] && w_phase == PH_WAIT && own_fail && !w_new_open) begin
        sess_set[i] = 1'b1;
        sess_phase[i*PH_W+:PH_W] = PH_NORMAL;
      end

      // OUTPUTS
      // A hold candidate's skip counts from message 0 of its packet, so its index is added.
      source[i*SRC_W+:SRC_W] = w_source;
      expect_before[i*HFH_SEQ_W+:HFH_SEQ_W] = e_before;
      out_seq[i*HFH_SEQ_W+:HFH_SEQ_W] = in_order[i] ? e_before : hdr_seq[i*HFH_SEQ_W+:HFH_SEQ_W];
      if (started) begin
        out_skip[i*HFH_SKIP_W+:HFH_SKIP_W] = cand_index;
      end else if (!in_order[i]) begin
        out_skip[i*HFH_SKIP_W+:HFH_SKIP_W] = {HFH_SKIP_W{1'b0}};
      end else if (is_cand) begin
        out_skip[i*HFH_SKIP_W+:HFH_SKIP_W] = offset + cand_index;
      end else begin
        out_skip[i*HFH_SKIP_W+:HFH_SKIP_W] = offset;
      end
      out_flags[i*3+2] = (i[HFH_LINE_W-1:0] == HFH_LINE_REC) || is_fix || (is_cand && cand_recovered);
      out_flags[i*3+1] = first[i] || held_new[i] || started;
      out_flags[i*3+0] = in_order[i] && w_gap;
      winner[i*H_W+:H_W] = w_win_handle;
      winner_line[i*HFH_LINE_W+:HFH_LINE_W] = w_win_line;
      save_gap[i] = w_gap;
      cancel_first[i*HFH_SEQ_W+:HFH_SEQ_W] = first[i] ? hdr_seq[i*HFH_SEQ_W+:HFH_SEQ_W] : e_before;
    end
  end

endmodule
