// Stage 1 of the arbiter: decides the cycle's headers in line order on corrected channel state.

module hfh_arb_decide (
    hdr_live,
    hdr_kind,
    hdr_channel,
    hdr_same_channel,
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
    cand_release,
    cand_good,
    cand_empty,
    cand_start,
    cand_open,
    cand_index,
    cand_recovered,
    cand_divert,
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
    st_valid,
    st_gap,
    st_start,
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
    rec_start,
    fc_hit,
    fc_bad,
    new_commit,
    new_drop,
    new_open,
    kept_channel,
    rec_shadowed,
    promote_open,
    promote_drop,
    cand_stale,
    lost_end,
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

  localparam L = HFH_LINES;
  localparam H_W = HFH_HANDLE_W;
  localparam SRC_W = 3;
  localparam [SRC_W-1:0] SRC_FWD = 3'd0;  // E after the previous cycle's writes
  localparam [SRC_W-1:0] SRC_RESTORE = 3'd1;  // restore value of the channel's pending winner
  localparam SLOT_W = 2;
  localparam PAIRS = HFH_LINES - 1;

  input wire [L-1:0] hdr_live;  // valid and not quiesced
  input wire [L*HFH_KIND_W-1:0] hdr_kind;
  input wire [L*HFH_CH_W-1:0] hdr_channel;
  input wire [L*PAIRS-1:0] hdr_same_channel;  // [i*3+k] header i and header k, k < i
  input wire [L*HFH_SEQ_W-1:0] hdr_seq;
  // The last header's end is the end of no earlier header.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [L*HFH_SEQ_W-1:0] hdr_end;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [L-1:0] hdr_own;  // own frame check in the same cycle
  input wire [L-1:0] hdr_own_bad;
  input wire [L*PAIRS-1:0] hdr_same_session;  // [i*3+k] session of i equals that of k
  input wire [L-1:0] hdr_unmatched;  // recovery-line data with no request open
  input wire hdr_fix;  // slot 0 holds a rebuilt packet for the fix lane
  input wire hdr_cand;  // slot 0 holds a hold candidate for the hold lane
  input wire [L-1:0] hdr_keep_ok;  // a handle is ready and the source register is free
  input wire [L*H_W-1:0] hdr_handle;  // handle that slot i's packet takes
  input wire cand_release;  // the candidate releases the range that ends at its s
  input wire cand_good;
  input wire cand_empty;  // no messages: a held heartbeat or end of session
  input wire cand_start;  // first packet of a switched session
  input wire cand_open;  // its check is open on its line, whose record is free
  input wire [HFH_CNT_W-1:0] cand_index;
  input wire cand_recovered;
  input wire cand_divert;  // a diversion or follow of the candidate's channel is in flight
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
  input wire [L*PAIRS-1:0] pair_d_ge_end;  // [i*3+k] s of header k against header i
  input wire [L-1:0] st_valid;
  input wire [L-1:0] st_gap;
  input wire [L-1:0] st_start;  // the next delivered message carries the session flag
  input wire [L*SLOT_W-1:0] st_cur;
  input wire [L*SLOT_W-1:0] st_prev;
  input wire [L-1:0] st_prev_ok;
  input wire [L*HFH_PH_W-1:0] st_phase;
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
  input wire [L-1:0] rec_start;
  input wire [L-1:0] fc_hit;
  input wire [L-1:0] fc_bad;
  input wire [L-1:0] new_commit;  // good check of line l's new-session packet
  input wire [L-1:0] new_drop;  // the channel's last open new-session packet failed
  input wire [L-1:0] new_open;  // line l keeps an open new-session packet after this cycle
  input wire [L*HFH_CH_W-1:0] kept_channel;
  input wire [L-1:0] rec_shadowed;  // the winner in record l keeps a shadow
  input wire [L-1:0] promote_open;  // line l keeps a promoted shadow whose check is open
  input wire [L-1:0] promote_drop;  // the channel's last tentative shadow failed
  input wire cand_stale;  // the candidate was offered before hold saw its channel's promotion
  input wire [L-1:0] lost_end;  // header i's channel lost its last tentative shadow
  output wire [L-1:0] direct;
  output wire [L-1:0] first;
  output wire [L-1:0] in_order;
  output wire [L-1:0] held;
  output wire [L-1:0] held_new;  // held packet of a new session
  output wire [L-1:0] held_empty;  // held heartbeat or end of session, count 0
  output wire [L-1:0] shadow;
  output wire [L*H_W-1:0] winner;
  output wire [L*HFH_LINE_W-1:0] winner_line;
  output wire [L-1:0] advance;  // heartbeat, release or empty offer moves E
  output wire [L-1:0] commit;  // state change that stands after the own check
  output wire [L-1:0] set_record;
  output wire cand_record;  // the candidate becomes the pending winner on its line's record
  output wire cand_grant;  // the candidate is answered direct
  output wire [L-1:0] wait_start;  // the header's session is written to the spare slot
  output wire [L-1:0] switched;  // a new session is held, counted as a switch
  output wire [L-1:0] duplicate;
  output wire [L-1:0] old_session;
  output wire [L-1:0] hold_drop;
  output wire [L-1:0] reset_drop;
  output wire [L-1:0] unmatched;
  output wire [L-1:0] heartbeat;
  output wire [L-1:0] end_of_session;
  output wire [L*SRC_W-1:0] source;
  output wire [L*HFH_SEQ_W-1:0] out_seq;
  output wire [L*HFH_SKIP_W-1:0] out_skip;
  output wire [L*3-1:0] out_flags;
  output wire [L-1:0] save_gap;
  output wire [L-1:0] save_start;
  output wire [L*HFH_SEQ_W-1:0] cancel_first;
  output wire [L-1:0] sess_set;  // the header writes the session fields below
  output wire [L*SLOT_W-1:0] sess_cur;
  output wire [L*SLOT_W-1:0] sess_prev;
  output wire [L-1:0] sess_prev_ok;
  output wire [L*HFH_PH_W-1:0] sess_phase;
  output wire [L*SLOT_W-1:0] sess_wait;

  // BASE STATE OF EACH HEADER'S CHANNEL
  // Stored state with this cycle's frame checks and new-session checks applied.
  reg [L-1:0] base_valid;
  reg [L-1:0] base_gap;
  reg [L-1:0] base_start;
  reg [L*SLOT_W-1:0] base_cur;
  reg [L*SLOT_W-1:0] base_prev;
  reg [L-1:0] base_prev_ok;
  reg [L*HFH_PH_W-1:0] base_phase;
  reg [L-1:0] base_new_open;
  reg [L-1:0] base_pending;
  reg [L-1:0] base_win_data;
  reg [L-1:0] base_promote_wait;
  reg [L*H_W-1:0] base_win_handle;
  reg [L*HFH_LINE_W-1:0] base_win_line;
  reg [L*SRC_W-1:0] base_source;
  reg [L-1:0] record_free;

  always @* begin : b_base
    integer i;
    integer l;
    reg [HFH_CH_W-1:0] channel;
    reg fc_commit;
    reg fc_drop;
    reg promote_end;

    for (i = 0; i < L; i = i + 1) begin
      channel = hdr_channel[i*HFH_CH_W+:HFH_CH_W];
      base_valid[i] = st_valid[i];
      base_gap[i] = st_gap[i];
      base_start[i] = st_start[i];
      base_cur[i*SLOT_W+:SLOT_W] = st_cur[i*SLOT_W+:SLOT_W];
      base_prev[i*SLOT_W+:SLOT_W] = st_prev[i*SLOT_W+:SLOT_W];
      base_prev_ok[i] = st_prev_ok[i];
      base_phase[i*HFH_PH_W+:HFH_PH_W] = st_phase[i*HFH_PH_W+:HFH_PH_W];
      base_new_open[i] = 1'b0;
      base_pending[i] = 1'b0;
      base_win_data[i] = 1'b0;
      base_promote_wait[i] = 1'b0;
      base_win_handle[i*H_W+:H_W] = {H_W{1'b0}};
      base_win_line[i*HFH_LINE_W+:HFH_LINE_W] = {HFH_LINE_W{1'b0}};
      base_source[i*SRC_W+:SRC_W] = SRC_FWD;
      record_free[i] = !rec_valid[i] || fc_hit[i];
      fc_commit = 1'b0;
      fc_drop = 1'b0;
      promote_end = 1'b0;

      // FRAME CHECKS OF THIS CYCLE
      for (l = 0; l < L; l = l + 1) begin
        if (rec_valid[l] && rec_channel[l*HFH_CH_W+:HFH_CH_W] == channel) begin
          if (!fc_hit[l]) begin
            base_pending[i] = 1'b1;
            base_win_data[i] = rec_deliver[l] || rec_hold[l];
            base_win_handle[i*H_W+:H_W] = rec_handle[l*H_W+:H_W];
            base_win_line[i*HFH_LINE_W+:HFH_LINE_W] = l[HFH_LINE_W-1:0];
          end else if (fc_bad[l]) begin
            base_gap[i]   = rec_gap[l];
            base_start[i] = rec_start[l];
            if (rec_first[l] && rec_shadowed[l]) begin
              base_gap[i] = 1'b0;
              base_phase[i*HFH_PH_W+HFH_PH_PROMOTE] = 1'b1;
              base_promote_wait[i] = 1'b1;
            end else if (rec_first[l]) begin
              base_valid[i] = 1'b0;
              base_phase[i*HFH_PH_W+:HFH_PH_W] = HFH_PH_NORMAL;
            end else begin
              base_source[i*SRC_W+:SRC_W] = SRC_RESTORE;
            end
          end
        end
        if (kept_channel[l*HFH_CH_W+:HFH_CH_W] == channel) begin
          fc_commit = fc_commit || new_commit[l];
          fc_drop = fc_drop || new_drop[l];
          base_new_open[i] = base_new_open[i] || new_open[l];
          base_promote_wait[i] = base_promote_wait[i] || promote_open[l];
          promote_end = promote_end || promote_drop[l];
        end
      end

      // A good check of a held new-session packet switches the session, and the failure of
      // the last one drops the waiting session. Either leaves a promotion in progress.
      if (st_phase[i*HFH_PH_W+:HFH_STEP_W] == HFH_STEP_WAIT && fc_commit) begin
        base_prev[i*SLOT_W+:SLOT_W] = st_cur[i*SLOT_W+:SLOT_W];
        base_cur[i*SLOT_W+:SLOT_W] = st_wait[i*SLOT_W+:SLOT_W];
        base_prev_ok[i] = 1'b1;
        base_phase[i*HFH_PH_W+:HFH_STEP_W] = HFH_STEP_DRAIN;
      end else if (st_phase[i*HFH_PH_W+:HFH_STEP_W] == HFH_STEP_WAIT && fc_drop) begin
        base_phase[i*HFH_PH_W+:HFH_STEP_W] = HFH_STEP_NORMAL;
      end

      // The last tentative shadow failed or was lost, and a switch under it ends as well.
      promote_end = promote_end || lost_end[i];
      if (promote_end && st_phase[i*HFH_PH_W+HFH_PH_PROMOTE]) begin
        base_valid[i] = 1'b0;
        base_phase[i*HFH_PH_W+:HFH_PH_W] = HFH_PH_NORMAL;
        base_start[i] = 1'b0;
      end
    end
  end

  // HEADERS IN LINE ORDER
  // Each header starts from the state left by the last earlier header of its channel, or
  // from the base state. The channel compares are made in stage 0, so the select is early.
  wire [L-1:0] out_valid;
  wire [L-1:0] out_gap;
  wire [L-1:0] out_start;
  wire [L*SLOT_W-1:0] out_cur;
  wire [L*SLOT_W-1:0] out_prev;
  wire [L-1:0] out_prev_ok;
  wire [L*HFH_PH_W-1:0] out_phase;
  wire [L*SLOT_W-1:0] out_wait;
  wire [L-1:0] out_busy;
  wire [L*HFH_LANE_W-1:0] out_lane;
  wire [L-1:0] out_new_open;
  wire [L-1:0] out_pending;
  wire [L-1:0] out_win_data;
  wire [L-1:0] out_win_first;
  wire [L*H_W-1:0] out_win_handle;
  wire [L*HFH_LINE_W-1:0] out_win_line;
  wire [L*SRC_W-1:0] out_win_source;
  wire [L*SRC_W-1:0] out_source;
  wire [L*9-1:0] out_slot_source;
  // Only slot 0 takes hold candidates.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [L-1:0] cand_record_line;
  wire [L-1:0] cand_grant_line;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar gi;
  generate
    for (gi = 0; gi < L; gi = gi + 1) begin : g_hdr
      reg in_valid;
      reg in_gap;
      reg in_start;
      reg [SLOT_W-1:0] in_cur;
      reg [SLOT_W-1:0] in_prev;
      reg in_prev_ok;
      reg [HFH_PH_W-1:0] in_phase;
      reg [SLOT_W-1:0] in_wait;
      reg in_busy;
      reg [HFH_LANE_W-1:0] in_lane;
      reg in_new_open;
      reg in_pending;
      reg in_win_data;
      reg in_win_first;
      reg [H_W-1:0] in_win_handle;
      reg [HFH_LINE_W-1:0] in_win_line;
      reg [SRC_W-1:0] in_win_source;
      reg [SRC_W-1:0] in_source;
      reg [8:0] in_slot_source;

      always @* begin : b_in
        integer k;

        in_valid = base_valid[gi];
        in_gap = base_gap[gi];
        in_start = base_start[gi];
        in_cur = base_cur[gi*SLOT_W+:SLOT_W];
        in_prev = base_prev[gi*SLOT_W+:SLOT_W];
        in_prev_ok = base_prev_ok[gi];
        in_phase = base_phase[gi*HFH_PH_W+:HFH_PH_W];
        in_wait = st_wait[gi*SLOT_W+:SLOT_W];
        in_busy = st_busy[gi];
        in_lane = st_lane[gi*HFH_LANE_W+:HFH_LANE_W];
        in_new_open = base_new_open[gi];
        in_pending = base_pending[gi];
        in_win_data = base_win_data[gi];
        in_win_first = 1'b0;
        in_win_handle = base_win_handle[gi*H_W+:H_W];
        in_win_line = base_win_line[gi*HFH_LINE_W+:HFH_LINE_W];
        in_win_source = SRC_RESTORE;
        in_source = base_source[gi*SRC_W+:SRC_W];
        in_slot_source = 9'd0;
        for (k = 0; k < gi; k = k + 1) begin
          if (hdr_same_channel[gi*PAIRS+k]) begin
            in_valid = out_valid[k];
            in_gap = out_gap[k];
            in_start = out_start[k];
            in_cur = out_cur[k*SLOT_W+:SLOT_W];
            in_prev = out_prev[k*SLOT_W+:SLOT_W];
            in_prev_ok = out_prev_ok[k];
            in_phase = out_phase[k*HFH_PH_W+:HFH_PH_W];
            in_wait = out_wait[k*SLOT_W+:SLOT_W];
            in_busy = out_busy[k];
            in_lane = out_lane[k*HFH_LANE_W+:HFH_LANE_W];
            in_new_open = out_new_open[k];
            in_pending = out_pending[k];
            in_win_data = out_win_data[k];
            in_win_first = out_win_first[k];
            in_win_handle = out_win_handle[k*H_W+:H_W];
            in_win_line = out_win_line[k*HFH_LINE_W+:HFH_LINE_W];
            in_win_source = out_win_source[k*SRC_W+:SRC_W];
            in_source = out_source[k*SRC_W+:SRC_W];
            in_slot_source = out_slot_source[k*9+:9];
          end
        end
      end

      hfh_arb_decide_hdr #(
          .LINE(gi)
      ) u_hdr (
          .hdr_live        (hdr_live[gi]),
          .hdr_kind        (hdr_kind[gi*HFH_KIND_W+:HFH_KIND_W]),
          .hdr_seq         (hdr_seq[gi*HFH_SEQ_W+:HFH_SEQ_W]),
          .hdr_own         (hdr_own[gi]),
          .hdr_own_bad     (hdr_own_bad[gi]),
          .hdr_same_session(hdr_same_session[gi*PAIRS+:PAIRS]),
          .hdr_unmatched   (hdr_unmatched[gi]),
          .hdr_fix         (hdr_fix),
          .hdr_cand        (hdr_cand),
          .hdr_keep_ok     (hdr_keep_ok[gi]),
          .hdr_handle      (hdr_handle[gi*H_W+:H_W]),
          .hdr_record_free (record_free[gi]),
          .hdr_ends        (hdr_end[PAIRS*HFH_SEQ_W-1:0]),
          .cand_release    (cand_release),
          .cand_good       (cand_good),
          .cand_empty      (cand_empty),
          .cand_start      (cand_start),
          .cand_open       (cand_open),
          .cand_index      (cand_index),
          .cand_recovered  (cand_recovered),
          .cand_divert     (cand_divert),
          .cand_wait       (base_promote_wait[0] || cand_stale),
          .fwd_ge_seq      (fwd_ge_seq[gi]),
          .fwd_ge_end      (fwd_ge_end[gi]),
          .fwd_offset      (fwd_offset[gi*HFH_SKIP_W+:HFH_SKIP_W]),
          .fwd_expect      (fwd_expect[gi*HFH_SEQ_W+:HFH_SEQ_W]),
          .restore_ge_seq  (restore_ge_seq[gi]),
          .restore_ge_end  (restore_ge_end[gi]),
          .restore_offset  (restore_offset[gi*HFH_SKIP_W+:HFH_SKIP_W]),
          .restore_expect  (restore_expect[gi*HFH_SEQ_W+:HFH_SEQ_W]),
          .pair_ge_seq     (pair_ge_seq[gi*PAIRS+:PAIRS]),
          .pair_ge_end     (pair_ge_end[gi*PAIRS+:PAIRS]),
          .pair_offset     (pair_offset[gi*PAIRS*HFH_SKIP_W+:PAIRS*HFH_SKIP_W]),
          .pair_d_ge_end   (pair_d_ge_end[gi*PAIRS+:PAIRS]),
          .st_resetting    (st_resetting[gi]),
          .st_full         (st_full[gi]),
          .st_slot_eq      (st_slot_eq[gi*3+:3]),
          .in_valid        (in_valid),
          .in_gap          (in_gap),
          .in_start        (in_start),
          .in_cur          (in_cur),
          .in_prev         (in_prev),
          .in_prev_ok      (in_prev_ok),
          .in_phase        (in_phase),
          .in_wait         (in_wait),
          .in_busy         (in_busy),
          .in_lane         (in_lane),
          .in_new_open     (in_new_open),
          .in_pending      (in_pending),
          .in_win_data     (in_win_data),
          .in_win_first    (in_win_first),
          .in_win_handle   (in_win_handle),
          .in_win_line     (in_win_line),
          .in_win_source   (in_win_source),
          .in_source       (in_source),
          .in_slot_source  (in_slot_source),
          .out_valid       (out_valid[gi]),
          .out_gap         (out_gap[gi]),
          .out_start       (out_start[gi]),
          .out_cur         (out_cur[gi*SLOT_W+:SLOT_W]),
          .out_prev        (out_prev[gi*SLOT_W+:SLOT_W]),
          .out_prev_ok     (out_prev_ok[gi]),
          .out_phase       (out_phase[gi*HFH_PH_W+:HFH_PH_W]),
          .out_wait        (out_wait[gi*SLOT_W+:SLOT_W]),
          .out_busy        (out_busy[gi]),
          .out_lane        (out_lane[gi*HFH_LANE_W+:HFH_LANE_W]),
          .out_new_open    (out_new_open[gi]),
          .out_pending     (out_pending[gi]),
          .out_win_data    (out_win_data[gi]),
          .out_win_first   (out_win_first[gi]),
          .out_win_handle  (out_win_handle[gi*H_W+:H_W]),
          .out_win_line    (out_win_line[gi*HFH_LINE_W+:HFH_LINE_W]),
          .out_win_source  (out_win_source[gi*SRC_W+:SRC_W]),
          .out_source      (out_source[gi*SRC_W+:SRC_W]),
          .out_slot_source (out_slot_source[gi*9+:9]),
          .direct          (direct[gi]),
          .first           (first[gi]),
          .in_order        (in_order[gi]),
          .held            (held[gi]),
          .held_new        (held_new[gi]),
          .held_empty      (held_empty[gi]),
          .shadow          (shadow[gi]),
          .winner          (winner[gi*H_W+:H_W]),
          .winner_line     (winner_line[gi*HFH_LINE_W+:HFH_LINE_W]),
          .advance         (advance[gi]),
          .commit          (commit[gi]),
          .set_record      (set_record[gi]),
          .cand_record     (cand_record_line[gi]),
          .cand_grant      (cand_grant_line[gi]),
          .wait_start      (wait_start[gi]),
          .switched        (switched[gi]),
          .duplicate       (duplicate[gi]),
          .old_session     (old_session[gi]),
          .hold_drop       (hold_drop[gi]),
          .reset_drop      (reset_drop[gi]),
          .unmatched       (unmatched[gi]),
          .heartbeat       (heartbeat[gi]),
          .end_of_session  (end_of_session[gi]),
          .source          (source[gi*SRC_W+:SRC_W]),
          .out_seq         (out_seq[gi*HFH_SEQ_W+:HFH_SEQ_W]),
          .out_skip        (out_skip[gi*HFH_SKIP_W+:HFH_SKIP_W]),
          .out_flags       (out_flags[gi*3+:3]),
          .save_gap        (save_gap[gi]),
          .save_start      (save_start[gi]),
          .cancel_first    (cancel_first[gi*HFH_SEQ_W+:HFH_SEQ_W]),
          .sess_set        (sess_set[gi]),
          .sess_cur        (sess_cur[gi*SLOT_W+:SLOT_W]),
          .sess_prev       (sess_prev[gi*SLOT_W+:SLOT_W]),
          .sess_prev_ok    (sess_prev_ok[gi]),
          .sess_phase      (sess_phase[gi*HFH_PH_W+:HFH_PH_W]),
          .sess_wait       (sess_wait[gi*SLOT_W+:SLOT_W])
      );
    end
  endgenerate

  assign cand_record = cand_record_line[0];
  assign cand_grant  = cand_grant_line[0];

endmodule
