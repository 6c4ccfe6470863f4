// Decision of one stage 1 header on the channel state left by the earlier headers of its cycle.

module hfh_arb_decide_hdr (
    hdr_live,
    hdr_kind,
    hdr_seq,
    hdr_own,
    hdr_own_bad,
    hdr_same_session,
    hdr_unmatched,
    hdr_fix,
    hdr_cand,
    hdr_keep_ok,
    hdr_handle,
    hdr_record_free,
    hdr_ends,
    cand_release,
    cand_good,
    cand_empty,
    cand_start,
    cand_open,
    cand_index,
    cand_recovered,
    cand_divert,
    cand_wait,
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
    pair_d_ge_end,
    st_resetting,
    st_full,
    st_slot_eq,
    in_valid,
    in_gap,
    in_start,
    in_cur,
    in_prev,
    in_prev_ok,
    in_phase,
    in_wait,
    in_busy,
    in_lane,
    in_new_open,
    in_pending,
    in_win_data,
    in_win_first,
    in_win_handle,
    in_win_line,
    in_win_source,
    in_source,
    in_slot_source,
    out_valid,
    out_gap,
    out_start,
    out_cur,
    out_prev,
    out_prev_ok,
    out_phase,
    out_wait,
    out_busy,
    out_lane,
    out_new_open,
    out_pending,
    out_win_data,
    out_win_first,
    out_win_handle,
    out_win_line,
    out_win_source,
    out_source,
    out_slot_source,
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
    out_seq,
    out_skip,
    out_flags,
    save_gap,
    save_start,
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
  `include "hfh_arb_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter integer LINE = 0;  // slot of the header, 0 to 3

  localparam H_W = HFH_HANDLE_W;
  localparam SRC_W = 3;
  localparam [SRC_W-1:0] SRC_FWD = 3'd0;  // E after the previous cycle's writes
  localparam [SRC_W-1:0] SRC_RESTORE = 3'd1;  // restore value of the channel's pending winner
  localparam [SRC_W-1:0] SRC_HDR = 3'd2;  // end of same-cycle header 0, 1, 2 from here
  localparam SLOT_W = 2;
  localparam PAIRS = HFH_LINES - 1;

  // HEADER
  input wire hdr_live;  // valid and not quiesced
  input wire [HFH_KIND_W-1:0] hdr_kind;
  input wire [HFH_SEQ_W-1:0] hdr_seq;
  input wire hdr_own;  // own frame check in the same cycle
  input wire hdr_own_bad;
  input wire [PAIRS-1:0] hdr_same_session;  // [k] session equals that of header k
  input wire hdr_unmatched;  // recovery-line data with no request open
  input wire hdr_fix;  // a rebuilt packet for the fix lane
  input wire hdr_cand;  // a hold candidate for the hold lane
  input wire hdr_keep_ok;  // a handle is ready and the source register is free
  input wire [H_W-1:0] hdr_handle;
  input wire hdr_record_free;  // the line's record is free after this cycle's check
  input wire [PAIRS*HFH_SEQ_W-1:0] hdr_ends;  // ends of headers 0 to 2
  input wire cand_release;  // the candidate releases the range that ends at its s
  input wire cand_good;
  input wire cand_empty;  // no messages: a held heartbeat or end of session
  input wire cand_start;  // first packet of a switched session
  input wire cand_open;  // its check is open on its line, whose record is free
  input wire [HFH_CNT_W-1:0] cand_index;
  input wire cand_recovered;
  input wire cand_divert;  // a diversion or follow of the candidate's channel is in flight
  input wire cand_wait;  // a promoted shadow of the channel has its check open
  input wire fwd_ge_seq;
  input wire fwd_ge_end;
  input wire [HFH_SKIP_W-1:0] fwd_offset;
  input wire [HFH_SEQ_W-1:0] fwd_expect;
  input wire restore_ge_seq;
  input wire restore_ge_end;
  input wire [HFH_SKIP_W-1:0] restore_offset;
  input wire [HFH_SEQ_W-1:0] restore_expect;
  input wire [PAIRS-1:0] pair_ge_seq;  // [k] end of header k against this header
  input wire [PAIRS-1:0] pair_ge_end;
  input wire [PAIRS*HFH_SKIP_W-1:0] pair_offset;
  input wire [PAIRS-1:0] pair_d_ge_end;  // [k] s of header k at or after s + c
  input wire st_resetting;
  input wire st_full;  // packets in the lanes at the count's limit
  input wire [2:0] st_slot_eq;  // header session equals stored slot j

  // CHANNEL STATE BEFORE THIS HEADER
  input wire in_valid;
  input wire in_gap;
  input wire in_start;  // the next delivered message carries the session flag
  input wire [SLOT_W-1:0] in_cur;
  input wire [SLOT_W-1:0] in_prev;
  input wire in_prev_ok;
  input wire [HFH_PH_W-1:0] in_phase;
  input wire [SLOT_W-1:0] in_wait;
  input wire in_busy;
  input wire [HFH_LANE_W-1:0] in_lane;
  input wire in_new_open;
  input wire in_pending;
  input wire in_win_data;  // the pending winner is a data packet with a handle
  input wire in_win_first;  // a first packet of this cycle, whose d is its own s
  input wire [H_W-1:0] in_win_handle;
  input wire [HFH_LINE_W-1:0] in_win_line;
  input wire [SRC_W-1:0] in_win_source;  // compare source of the winner's d
  input wire [SRC_W-1:0] in_source;
  input wire [8:0] in_slot_source;  // per slot 0 stored, k+1 written by header k

  // CHANNEL STATE AFTER THIS HEADER
  output reg out_valid;
  output reg out_gap;
  output reg out_start;
  output reg [SLOT_W-1:0] out_cur;
  output reg [SLOT_W-1:0] out_prev;
  output reg out_prev_ok;
  output reg [HFH_PH_W-1:0] out_phase;
  output reg [SLOT_W-1:0] out_wait;
  output reg out_busy;
  output reg [HFH_LANE_W-1:0] out_lane;
  output reg out_new_open;
  output reg out_pending;
  output reg out_win_data;
  output reg out_win_first;
  output reg [H_W-1:0] out_win_handle;
  output reg [HFH_LINE_W-1:0] out_win_line;
  output reg [SRC_W-1:0] out_win_source;
  output reg [SRC_W-1:0] out_source;
  output reg [8:0] out_slot_source;

  // DECISION
  output reg direct;
  output reg first;  // the header gives the channel its state, direct or held
  output reg in_order;
  output reg held;
  output reg held_new;  // held packet of a new session
  output reg held_empty;  // held heartbeat or end of session, count 0
  output reg shadow;
  output reg [H_W-1:0] winner;
  output reg [HFH_LINE_W-1:0] winner_line;
  output reg advance;  // heartbeat, release or empty offer moves E
  output reg commit;  // state change that stands after the own check
  output reg set_record;
  output reg cand_record;  // the candidate becomes the pending winner on its line's record
  output reg cand_grant;  // the candidate is answered direct
  output reg wait_start;  // the header's session is written to the spare slot
  output reg switched;  // a new session is held, counted as a switch
  output reg duplicate;
  output reg old_session;
  output reg hold_drop;
  output reg reset_drop;
  output reg unmatched;
  output reg heartbeat;
  output reg end_of_session;
  output reg [SRC_W-1:0] source;
  output reg [HFH_SEQ_W-1:0] out_seq;
  output reg [HFH_SKIP_W-1:0] out_skip;
  output reg [2:0] out_flags;
  output reg save_gap;
  output reg save_start;
  output reg [HFH_SEQ_W-1:0] cancel_first;
  output reg sess_set;  // the header writes the session fields below
  output reg [SLOT_W-1:0] sess_cur;
  output reg [SLOT_W-1:0] sess_prev;
  output reg sess_prev_ok;
  output reg [HFH_PH_W-1:0] sess_phase;
  output reg [SLOT_W-1:0] sess_wait;

  integer j;
  integer pair;
  reg [2:0] slot_eq;
  reg [2:0] slot_source;
  reg eq_cur;
  reg eq_prev;
  reg eq_wait;
  reg record_free;
  reg is_fix;
  reg is_cand;
  reg own_good;
  reg own_fail;
  reg [HFH_LANE_W-1:0] own_lane;
  reg can_direct;
  reg line_busy;  // a packet of the channel is in lanes 0 to 3 and can still be diverted
  reg ge_seq;
  reg ge_end;
  reg d_ge_end;  // the pending winner's d is at or after s + c
  reg overlap;  // with the pending winner, kept as its shadow
  reg started;
  reg [HFH_SKIP_W-1:0] offset;
  reg [HFH_SEQ_W-1:0] e_before;
  reg [SLOT_W-1:0] free_slot;
  reg is_data;
  reg is_beat;
  reg active;
  reg promote;
  reg [HFH_STEP_W-1:0] step;
  reg draining;
  reg first_direct;
  reg first_held;  // held as the first packet, which starts a promotion

  always @* begin
    direct = 1'b0;
    first = 1'b0;
    first_direct = 1'b0;
    first_held = 1'b0;
    in_order = 1'b0;
    held = 1'b0;
    held_new = 1'b0;
    held_empty = 1'b0;
    shadow = 1'b0;
    advance = 1'b0;
    commit = 1'b0;
    set_record = 1'b0;
    cand_record = 1'b0;
    cand_grant = 1'b0;
    wait_start = 1'b0;
    switched = 1'b0;
    duplicate = 1'b0;
    old_session = 1'b0;
    hold_drop = 1'b0;
    reset_drop = 1'b0;
    unmatched = 1'b0;
    heartbeat = 1'b0;
    end_of_session = 1'b0;
    sess_set = 1'b0;
    ge_seq = 1'b0;
    ge_end = 1'b0;
    offset = {HFH_SKIP_W{1'b0}};
    e_before = {HFH_SEQ_W{1'b0}};
    slot_eq = 3'd0;
    slot_source = 3'd0;

    // SESSION MATCH
    for (j = 0; j < 3; j = j + 1) begin
      slot_source = in_slot_source[j*3+:3];
      slot_eq[j]  = st_slot_eq[j];
      for (pair = 0; pair < LINE; pair = pair + 1) begin
        if (slot_source == pair[2:0] + 3'd1) begin
          slot_eq[j] = hdr_same_session[pair];
        end
      end
    end
    eq_cur  = (in_cur == 2'd3) ? 1'b0 : slot_eq[in_cur];
    eq_prev = in_prev_ok && (in_prev != 2'd3) && slot_eq[in_prev];
    step = in_phase[HFH_STEP_W-1:0];
    draining = step == HFH_STEP_DRAIN;
    eq_wait = step == HFH_STEP_WAIT && (in_wait != 2'd3) && slot_eq[in_wait];

    // SEQUENCE MATCH
    if (in_source == SRC_FWD) begin
      ge_seq   = fwd_ge_seq;
      ge_end   = fwd_ge_end;
      offset   = fwd_offset;
      e_before = fwd_expect;
    end else if (in_source == SRC_RESTORE) begin
      ge_seq   = restore_ge_seq;
      ge_end   = restore_ge_end;
      offset   = restore_offset;
      e_before = restore_expect;
    end
    for (pair = 0; pair < LINE; pair = pair + 1) begin
      if (in_source == SRC_HDR + pair[SRC_W-1:0]) begin
        ge_seq   = pair_ge_seq[pair];
        ge_end   = pair_ge_end[pair];
        offset   = pair_offset[pair*HFH_SKIP_W+:HFH_SKIP_W];
        e_before = hdr_ends[pair*HFH_SEQ_W+:HFH_SEQ_W];
      end
    end

    // The winner's d is the E its header was decided on, so the compare comes from the
    // same source. A first packet of this cycle names its own line, and its d is its s.
    d_ge_end = restore_ge_end;
    if (in_win_source == SRC_FWD) begin
      d_ge_end = fwd_ge_end;
    end
    for (pair = 0; pair < LINE; pair = pair + 1) begin
      if (in_win_source == SRC_HDR + pair[SRC_W-1:0]) begin
        d_ge_end = in_win_first ? pair_d_ge_end[pair] : pair_ge_end[pair];
      end
    end
    overlap = in_pending && in_win_data && !d_ge_end;

    if (in_cur != 2'd0 && !(in_prev_ok && in_prev == 2'd0)) begin
      free_slot = 2'd0;
    end else if (in_cur != 2'd1 && !(in_prev_ok && in_prev == 2'd1)) begin
      free_slot = 2'd1;
    end else begin
      free_slot = 2'd2;
    end

    // DECISION
    is_data  = hdr_kind == HFH_KIND_DATA;
    is_beat  = hdr_kind == HFH_KIND_HEARTBEAT || hdr_kind == HFH_KIND_EOS;
    active   = hdr_live && !st_resetting;
    // A rebuilt packet goes to the fix lane and needs no record, because its check is good.
    is_fix   = hdr_fix && LINE == 0;
    is_cand  = hdr_cand && LINE == 0;
    own_lane = is_cand ? HFH_LANE_HOLD : is_fix ? HFH_LANE_FIX : LINE[HFH_LANE_W-1:0];
    if (is_cand) begin
      record_free = cand_good || cand_open;
    end else begin
      record_free = is_fix || hdr_record_free;
    end
    can_direct = !in_pending && !(in_busy && in_lane != own_lane) && record_free && !st_full;
    line_busy = in_busy && in_lane < HFH_LANE_FIX;
    own_good = is_fix || (hdr_own && !hdr_own_bad);
    own_fail = hdr_own && hdr_own_bad;
    started = 1'b0;
    promote = in_phase[HFH_PH_PROMOTE];

    reset_drop = hdr_live && !is_cand && st_resetting && (is_data || is_beat);

    // A reply that no request asked for is discarded before any sequence rule.
    unmatched = active && is_data && hdr_unmatched;

    if (active && is_cand && in_valid) begin
      // Offers and range releases, decided like line headers. An offer without messages is
      // discarded once E has reached its s, and never moves E. None is decided while a
      // diversion may still move E back, and no release moves E forward while a packet
      // that its lane can still divert is in lanes 0 to 3.
      if (cand_divert) begin
        held = 1'b1;
      end else if (cand_start) begin
        // The promoted packet is granted before the new session starts.
        started = draining && !promote && !in_pending && !in_busy;
        held = draining && !started;
      end else if (promote) begin
        // The first offer with messages whose check passed is granted as a first packet.
        started = cand_good && !cand_release && !cand_empty && !in_pending && !in_busy &&
            !cand_wait;
        held = !started;
      end else if (cand_release) begin
        advance = !in_pending && !line_busy && !ge_seq;
        held = (in_pending || line_busy) && !ge_seq;
      end else if (cand_empty) begin
        held = !ge_seq;
      end else if (ge_end) begin
        shadow = overlap;
        duplicate = !overlap;
      end else if (ge_seq && can_direct && (cand_good || !in_start)) begin
        // The session flag is given only to an offer whose check passed.
        in_order = 1'b1;
      end else begin
        held = 1'b1;
      end
    end else if (active && is_data && !is_cand && !hdr_unmatched) begin
      if (in_valid && eq_prev) begin
        old_session = 1'b1;
      end else if (!in_valid) begin
        // A first packet that cannot go direct is held, and the channel waits for its
        // offer in a promotion, with E at the packet's end so that no range lies before it.
        first_direct = can_direct && hdr_keep_ok;
        first_held = !can_direct && hdr_keep_ok;
        hold_drop = !hdr_keep_ok;
      end else if ((draining && !eq_cur) || (step == HFH_STEP_WAIT && !eq_cur && !eq_wait)) begin
        // A third session while a switch runs.
        old_session = 1'b1;
      end else if (promote && !draining && eq_cur) begin
        held = hdr_keep_ok;
        hold_drop = !hdr_keep_ok;
      end else if (draining || !eq_cur) begin
        held_new  = hdr_keep_ok;
        hold_drop = !hdr_keep_ok;
      end else if (ge_end) begin
        shadow = overlap && hdr_keep_ok;
        duplicate = !overlap;
        hold_drop = overlap && !hdr_keep_ok;
      end else if (ge_seq && can_direct && hdr_keep_ok) begin
        in_order = 1'b1;
      end else begin
        held = hdr_keep_ok;
        hold_drop = !hdr_keep_ok;
      end
    end

    // A heartbeat beyond E is held without messages, so the span it skips is a range that
    // copies, FEC and requests can still fill. It never moves E itself.
    if (active && is_beat) begin
      heartbeat = hdr_kind == HFH_KIND_HEARTBEAT;
      end_of_session = hdr_kind == HFH_KIND_EOS;
      if (in_valid && eq_cur && !eq_prev && !draining && !promote && !ge_seq) begin
        held_empty = hdr_keep_ok;
      end
    end

    first  = first_direct || first_held;
    held   = held || held_new || held_empty || first_held;
    direct = first_direct || in_order || started;
    commit = (direct || advance || first_held) && !own_fail;
    if (is_cand) begin
      cand_record = in_order && !cand_good;
      cand_grant  = direct || (cand_release && advance);
      set_record  = cand_record;
    end else begin
      set_record = (direct || advance) && !hdr_own && !is_fix;
    end

    // SESSION CHANGES
    // A held new-session packet starts the wait in the spare slot, and one whose check
    // is good (its own check with the header, or a rebuilt packet) switches at once.
    sess_cur = in_cur;
    sess_prev = in_prev;
    sess_prev_ok = in_prev_ok;
    sess_phase = in_phase;
    sess_wait = in_wait;
    if (first && commit) begin
      sess_set = 1'b1;
      sess_cur = 2'd0;
      sess_prev = 2'd0;
      sess_prev_ok = 1'b0;
      sess_phase = first_held ? HFH_PH_PROMOTE_ONLY : HFH_PH_NORMAL;
    end
    // A promotion grant leaves a switch that waits or drains to go on after it.
    if (started && commit) begin
      sess_set   = 1'b1;
      sess_phase = {1'b0, promote ? step : HFH_STEP_NORMAL};
    end
    switched = held_new && step == HFH_STEP_NORMAL;
    if (held_new && step == HFH_STEP_NORMAL && !own_fail) begin
      wait_start = 1'b1;
      sess_set   = 1'b1;
      sess_wait  = free_slot;
      sess_phase = {promote, HFH_STEP_WAIT};
    end
    if (held_new && !draining && own_good) begin
      sess_set = 1'b1;
      sess_prev = in_cur;
      sess_cur = (step == HFH_STEP_NORMAL) ? free_slot : in_wait;
      sess_prev_ok = 1'b1;
      sess_phase = {promote, HFH_STEP_DRAIN};
    end
    if (held_new && step == HFH_STEP_WAIT && own_fail && !in_new_open) begin
      sess_set   = 1'b1;
      sess_phase = {promote, HFH_STEP_NORMAL};
    end

    // OUTPUTS
    // A hold candidate's skip counts from message 0 of its packet, so its index is added.
    source  = in_source;
    out_seq = in_order ? e_before : hdr_seq;
    if (started) begin
      out_skip = cand_index;
    end else if (!in_order) begin
      out_skip = {HFH_SKIP_W{1'b0}};
    end else if (is_cand) begin
      out_skip = offset + cand_index;
    end else begin
      out_skip = offset;
    end
    out_flags[2] = (LINE[HFH_LINE_W-1:0] == HFH_LINE_REC) || is_fix || (is_cand && cand_recovered);
    out_flags[1] = first_direct || held_new || started || (in_order && in_start);
    out_flags[0] = in_order && in_gap && !in_start;
    winner = in_win_handle;
    winner_line = in_win_line;
    save_gap = in_gap;
    save_start = in_start && !first_direct;
    cancel_first = first_direct ? hdr_seq : e_before;

    // STATE FOR THE LATER HEADERS OF THE CHANNEL
    out_valid = in_valid;
    out_gap = in_gap;
    out_start = in_start;
    out_source = in_source;
    out_slot_source = in_slot_source;
    if (commit) begin
      out_source = SRC_HDR + LINE[SRC_W-1:0];
      out_gap = advance;
      if (first || direct) begin
        out_start = 1'b0;
      end
      if (first) begin
        out_valid = 1'b1;
        out_slot_source[2:0] = LINE[2:0] + 3'd1;
      end
    end
    if (wait_start) begin
      out_slot_source[sess_wait*3+:3] = LINE[2:0] + 3'd1;
    end
    out_cur = in_cur;
    out_prev = in_prev;
    out_prev_ok = in_prev_ok;
    out_phase = in_phase;
    out_wait = in_wait;
    if (sess_set) begin
      out_cur = sess_cur;
      out_prev = sess_prev;
      out_prev_ok = sess_prev_ok;
      out_phase = sess_phase;
      out_wait = sess_wait;
    end
    out_new_open = in_new_open || (held_new && !hdr_own);
    out_pending = in_pending;
    out_win_data = in_win_data;
    out_win_first = in_win_first;
    out_win_handle = in_win_handle;
    out_win_line = in_win_line;
    out_win_source = in_win_source;
    if (set_record) begin
      out_pending = 1'b1;
      out_win_data = direct;
      out_win_first = first_direct;
      out_win_handle = hdr_handle;
      out_win_line = LINE[HFH_LINE_W-1:0];
      out_win_source = first_direct ? SRC_HDR + LINE[SRC_W-1:0] : in_source;
    end
    out_busy = in_busy || direct;
    out_lane = direct ? LINE[HFH_LANE_W-1:0] : in_lane;
  end

endmodule
