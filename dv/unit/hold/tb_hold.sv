module tb_hold;

  /* verilator lint_off UNUSEDPARAM */
  `include "hfh_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int L = 4;
  localparam int S = 5;
  localparam int CH = 64;
  localparam longint NONE = -1;
  localparam bit [1:0] DISCARD = 2'd0;
  localparam bit [1:0] DIRECT = 2'd1;
  localparam bit [1:0] HOLD = 2'd2;
  localparam bit [1:0] SHADOW = 2'd3;
  localparam int FLAG_GAP = 0;  // arb_dec_flags {recovered, session, gap}

  // CLOCK AND DUT
  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic rst_n;
  logic clear;
  logic [S-1:0] src_beat_valid;
  logic [S*64-1:0] src_beat_data;
  logic [S*8-1:0] src_beat_keep;
  logic [S-1:0] src_beat_first;
  logic [S-1:0] src_beat_last;
  wire fix_beat_ready;
  logic [L-1:0] arb_dec_valid;
  logic [L*2-1:0] arb_dec_action;
  logic [L*10-1:0] arb_dec_handle;
  logic [L*6-1:0] arb_dec_channel;
  logic [L*64-1:0] arb_dec_seq;
  logic [L*16-1:0] arb_dec_skip;
  logic [L*16-1:0] arb_dec_count;
  logic [L*11-1:0] arb_dec_plen;
  logic [L*3-1:0] arb_dec_poff;
  logic [L*8-1:0] arb_dec_moff;
  logic [L*4-1:0] arb_dec_lenfmt;
  logic [L*4-1:0] arb_dec_seqw;
  logic [L*64-1:0] arb_dec_time;
  logic [L*3-1:0] arb_dec_flags;
  logic [L*10-1:0] arb_dec_winner;
  logic [L-1:0] arb_dec_first;
  logic fix_dec_valid;
  logic [S-1:0] arb_res_valid;
  logic [S-1:0] arb_res_bad;
  logic [S*10-1:0] arb_res_handle;
  wire [S-1:0] hold_hdl_valid;
  wire [S*10-1:0] hold_hdl_handle;
  wire hold_cand_valid;
  logic hold_cand_ready;
  wire hold_cand_release;
  wire [5:0] hold_cand_channel;
  wire [9:0] hold_cand_handle;
  wire [63:0] hold_cand_seq;
  wire [15:0] hold_cand_count;
  wire [15:0] hold_cand_index;
  wire hold_cand_good;
  wire hold_cand_start;
  wire hold_cand_recovered;
  logic arb_grant_valid;
  logic [1:0] arb_grant_action;
  logic [9:0] arb_grant_handle;
  logic [63:0] arb_grant_seq;
  logic [15:0] arb_grant_skip;
  logic [2:0] arb_grant_flags;
  logic [9:0] arb_grant_winner;
  wire [5:0] hold_exp_channel;
  logic [63:0] arb_exp_value;
  logic [63:0] arb_wake;
  logic arb_chan_clear_valid;
  logic [5:0] arb_chan_clear_channel;
  logic [5:0] msg_admit_valid;
  logic [5:0] msg_admit_divert;
  logic [6*16-1:0] msg_admit_index;
  logic [6*6-1:0] msg_admit_channel;
  wire hold_beat_valid;
  logic hold_beat_ready;
  wire [63:0] hold_beat_data;
  wire [7:0] hold_beat_keep;
  wire hold_beat_first;
  wire hold_beat_last;
  wire hold_dec_valid;
  wire [1:0] hold_dec_action;
  wire [5:0] hold_dec_channel;
  wire [63:0] hold_dec_seq;
  wire [15:0] hold_dec_skip;
  wire [15:0] hold_dec_count;
  wire [10:0] hold_dec_plen;
  wire [2:0] hold_dec_poff;
  wire [7:0] hold_dec_moff;
  wire [3:0] hold_dec_lenfmt;
  wire [3:0] hold_dec_seqw;
  wire [63:0] hold_dec_time;
  wire [2:0] hold_dec_flags;
  wire hold_chk_valid;
  wire hold_chk_bad;
  wire [5:0] hold_chk_channel;
  wire [63:0] hold_chk_first;
  wire [63:0] hold_chk_end;
  wire [63:0] hold_chk_time;
  wire sus_wr_ready;
  wire sus_done_valid;
  wire [5:0] sus_done_row;
  wire sus_done_ok;
  wire sus_rd_ready;
  wire sus_rsp_valid;
  wire [255:0] sus_rsp_data;
  wire [13:0] hold_free_words;
  wire rng_valid;
  wire [1:0] rng_kind;
  wire [5:0] rng_channel;
  wire [1:0] rng_slot;
  wire [63:0] rng_first;
  wire [63:0] rng_end;
  wire rng_force_valid;
  wire [5:0] rng_force_channel;
  logic gap_rel_valid;
  wire gap_rel_ready;
  logic [5:0] gap_rel_channel;
  logic [1:0] gap_rel_slot;
  wire [HFH_FX_EV_N*HFH_EV_CNT_W-1:0] hold_event;
  wire hold_drop_event;
  wire [CH-1:0] hold_chan_busy;
  wire hold_shadow_lost_valid;
  wire [9:0] hold_shadow_lost_handle;
  wire [5:0] hold_shadow_lost_channel;

  hfh_hold dut (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .src_beat_valid(src_beat_valid),
      .src_beat_data(src_beat_data),
      .src_beat_keep(src_beat_keep),
      .src_beat_first(src_beat_first),
      .src_beat_last(src_beat_last),
      .fix_beat_ready(fix_beat_ready),
      .arb_dec_valid(arb_dec_valid),
      .arb_dec_action(arb_dec_action),
      .arb_dec_handle(arb_dec_handle),
      .arb_dec_channel(arb_dec_channel),
      .arb_dec_seq(arb_dec_seq),
      .arb_dec_skip(arb_dec_skip),
      .arb_dec_count(arb_dec_count),
      .arb_dec_plen(arb_dec_plen),
      .arb_dec_poff(arb_dec_poff),
      .arb_dec_moff(arb_dec_moff),
      .arb_dec_lenfmt(arb_dec_lenfmt),
      .arb_dec_seqw(arb_dec_seqw),
      .arb_dec_time(arb_dec_time),
      .arb_dec_flags(arb_dec_flags),
      .arb_dec_winner(arb_dec_winner),
      .arb_dec_first(arb_dec_first),
      .fix_dec_valid(fix_dec_valid),
      .fix_dec_action(2'd0),
      .fix_dec_handle(10'd0),
      .fix_dec_channel(6'd0),
      .fix_dec_seq(64'd0),
      .fix_dec_skip(16'd0),
      .fix_dec_count(16'd0),
      .fix_dec_plen(11'd0),
      .fix_dec_poff(3'd0),
      .fix_dec_moff(8'd0),
      .fix_dec_lenfmt(4'd0),
      .fix_dec_seqw(4'd0),
      .fix_dec_time(64'd0),
      .fix_dec_flags(3'd0),
      .fix_dec_winner(10'd0),
      .arb_res_valid(arb_res_valid),
      .arb_res_bad(arb_res_bad),
      .arb_res_handle(arb_res_handle),
      .hold_hdl_valid(hold_hdl_valid),
      .hold_hdl_handle(hold_hdl_handle),
      .hold_cand_valid(hold_cand_valid),
      .hold_cand_ready(hold_cand_ready),
      .hold_cand_release(hold_cand_release),
      .hold_cand_channel(hold_cand_channel),
      .hold_cand_handle(hold_cand_handle),
      .hold_cand_seq(hold_cand_seq),
      .hold_cand_count(hold_cand_count),
      .hold_cand_index(hold_cand_index),
      .hold_cand_good(hold_cand_good),
      .hold_cand_start(hold_cand_start),
      .hold_cand_recovered(hold_cand_recovered),
      .arb_grant_valid(arb_grant_valid),
      .arb_grant_action(arb_grant_action),
      .arb_grant_handle(arb_grant_handle),
      .arb_grant_seq(arb_grant_seq),
      .arb_grant_skip(arb_grant_skip),
      .arb_grant_flags(arb_grant_flags),
      .arb_grant_winner(arb_grant_winner),
      .hold_exp_channel(hold_exp_channel),
      .arb_exp_value(arb_exp_value),
      .arb_wake(arb_wake),
      .arb_chan_clear_valid(arb_chan_clear_valid),
      .arb_chan_clear_channel(arb_chan_clear_channel),
      .msg_admit_valid(msg_admit_valid),
      .msg_admit_divert(msg_admit_divert),
      .msg_admit_index(msg_admit_index),
      .msg_admit_channel(msg_admit_channel),
      .hold_beat_valid(hold_beat_valid),
      .hold_beat_ready(hold_beat_ready),
      .hold_beat_data(hold_beat_data),
      .hold_beat_keep(hold_beat_keep),
      .hold_beat_first(hold_beat_first),
      .hold_beat_last(hold_beat_last),
      .hold_dec_valid(hold_dec_valid),
      .hold_dec_action(hold_dec_action),
      .hold_dec_channel(hold_dec_channel),
      .hold_dec_seq(hold_dec_seq),
      .hold_dec_skip(hold_dec_skip),
      .hold_dec_count(hold_dec_count),
      .hold_dec_plen(hold_dec_plen),
      .hold_dec_poff(hold_dec_poff),
      .hold_dec_moff(hold_dec_moff),
      .hold_dec_lenfmt(hold_dec_lenfmt),
      .hold_dec_seqw(hold_dec_seqw),
      .hold_dec_time(hold_dec_time),
      .hold_dec_flags(hold_dec_flags),
      .hold_chk_valid(hold_chk_valid),
      .hold_chk_bad(hold_chk_bad),
      .hold_chk_channel(hold_chk_channel),
      .hold_chk_first(hold_chk_first),
      .hold_chk_end(hold_chk_end),
      .hold_chk_time(hold_chk_time),
      .sus_wr_valid(1'b0),
      .sus_wr_ready(sus_wr_ready),
      .sus_wr_row(6'd0),
      .sus_wr_data(64'd0),
      .sus_wr_last(1'b0),
      .sus_done_valid(sus_done_valid),
      .sus_done_row(sus_done_row),
      .sus_done_ok(sus_done_ok),
      .sus_free_valid(1'b0),
      .sus_free_row(6'd0),
      .sus_rd_valid(1'b0),
      .sus_rd_ready(sus_rd_ready),
      .sus_rd_row(6'd0),
      .sus_rd_word(6'd0),
      .sus_rsp_valid(sus_rsp_valid),
      .sus_rsp_data(sus_rsp_data),
      .hold_free_words(hold_free_words),
      .rng_valid(rng_valid),
      .rng_kind(rng_kind),
      .rng_channel(rng_channel),
      .rng_slot(rng_slot),
      .rng_first(rng_first),
      .rng_end(rng_end),
      .rng_force_valid(rng_force_valid),
      .rng_force_channel(rng_force_channel),
      .gap_rel_valid(gap_rel_valid),
      .gap_rel_ready(gap_rel_ready),
      .gap_rel_channel(gap_rel_channel),
      .gap_rel_slot(gap_rel_slot),
      .gap_rel_reason(2'd0),
      .hold_event(hold_event),
      .hold_drop_event(hold_drop_event),
      .hold_chan_busy(hold_chan_busy),
      .hold_shadow_lost_valid(hold_shadow_lost_valid),
      .hold_shadow_lost_handle(hold_shadow_lost_handle),
      .hold_shadow_lost_channel(hold_shadow_lost_channel)
  );

  // PACKETS
  typedef struct {
    int id;
    int line;
    int channel;
    longint s;
    int c;
    bit bad;
    int beats;
    longint stamp;
    bit [63:0] data[$];
    bit [7:0] last_keep;
    int divert;  // message index at which a direct lane diverts, -1 never
    int admit_delay;  // cycles from a direct decision to its admission report
    int skip;  // skip of the direct decision
    int epoch;  // diversion epoch of the channel at the direct decision
    bit follow;  // reported as a follow diversion
    longint decided_at;
    // decided
    bit [1:0] action;
    int handle;
    longint first;  // first undelivered sequence in hold
    bit checked;
    bit check_bad;
    bit live;  // kept in hold and not yet released or freed
    bit was_direct;
    longint checked_at;
    bit in_lane;
    bit lane_end;
    bit expect_drop;  // the spec drops it when it is placed (fifth range)
    int session;
    bit new_session;  // held with the new-session flag, kept apart until the start
    bit freed_shadow;  // a shadow of a winner that passed, which hold may still offer
    bit kept;  // took a handle at its decision
    bit dup_copy;  // a second copy of held data, which hold may free at placement
    bit may_drop;  // needed a fifth segment: parked, or dropped when another one is parked
    bit promoted;  // a shadow of a failed first packet, its check still open
    bit former_shadow;  // a shadow turned into a held packet by its winner's bad check
    bit shadowed;  // decided or answered SHADOW at some time
    bit lose_expected;  // kept while the store has no page for it
    bit lost;  // reported on hold_shadow_lost
    int lost_reports;
    longint ended_at;  // cycle of its last beat on the line
    longint freed_at;  // cycle its winner's good check freed it as a shadow
  } pkt_t;
  pkt_t pk[$];

  // REFERENCE ARBITER STATE
  longint expect_seq[CH];
  bit pw[CH];
  int pw_id[CH];
  longint pw_d[CH];
  int in_lanes[CH];
  int lane_of[CH];  // lane of the channel's packets while in_lanes is not 0
  bit gap_next[CH];
  bit wake_next[CH];
  longint exp_next;
  longint rollback_at[CH];

  // First packets and heartbeat winners: a failed first packet with shadows starts a
  // promotion, which keeps E at the packet end and grants the lowest passed shadow that hold
  // offers as the first packet. A heartbeat that moved E is a winner without a handle, and a
  // copy of its span is held behind E.
  bit first_next[CH];  // the channel's next direct packet is its first packet
  bit pw_first[CH];
  bit promo[CH];
  bit beat[CH];
  longint beat_d[CH];
  bit beat_gap[CH];
  int promo_grants;
  int promo_granted_id[CH];  // packet granted as the first packet by the last promotion

  // A channel without state takes its next data packet as a first packet, from its first
  // message. It comes back to that state when a failed first packet keeps no shadow.
  bit nostate[CH];

  // Shadows the store could not keep. While store_exhausted is set no line packet finds a
  // page, so every kept packet is marked lose_expected. A reported shadow keeps its handle
  // until its own check.
  bit store_exhausted;
  int lost_reports;
  int lost_wait[$];

  // Diversions: the arbiter writes E back write_delay cycles after the lane's report, and a
  // lane diverts whole a later direct packet of a channel it marked, while the epoch matches.
  bit epoch[CH];
  bit mark_valid[L][CH];
  bit mark_epoch[L][CH];
  int write_delay;
  bit write_pending[CH];
  longint write_at[CH];
  int write_id[CH];
  int lead_id[L][CH];  // latest leading diversion of each lane, -1 none
  longint lead_write_at[L][CH];  // cycle of its E write

  // Sessions: the arbiter's current and previous session, the waiting one (-1 none), and
  // whether a committed switch still drains the old session.
  int sess_cur[CH];
  int sess_prev[CH];
  int sess_wait[CH];
  bit draining[CH];
  int session_starts;
  longint busy_due[CH];

  // Sequence field of each channel: width in bytes and the field value of reference
  // sequence 0. The reference counts without wrapping, and the ports carry the field.
  int seq_w[CH];
  longint seq_base[CH];

  // Admission queues: direct packets of each source whose admission report has not come,
  // oldest first, and the newest kept packet of the source (the one in its register).
  int unreported[S][$];
  int newest_kept[S];
  longint last_admit_at[S];
  int hold_drops;  // line decisions discarded for want of a ready handle

  // Span force: forces expected from far placements and those seen, per channel
  int force_due[CH];
  int forces_seen[CH];
  bit span_check;
  bit segment_limit;  // the reference drops a packet that needs a fifth segment
  bit fifth_seen[CH];  // a packet of the channel needed a fifth segment, so its ranges are open
  bit force_release;  // the gap model answers a force with the oldest real range
  int force_q[$];
  longint force_at[$];

  // SINK, per channel
  bit loss_check;
  longint gap_set_at[CH];
  int skipped_messages;
  int line_gap;  // idle cycles after each packet on a line
  longint sink_next[CH];
  int delivered[CH];
  longint cancels;
  longint gaps_seen;

  // gap unit model: slots seen on rng
  bit slot_used[CH*4];
  bit slot_real[CH*4];
  longint slot_first[CH*4];
  longint slot_end[CH*4];
  longint slot_real_at[CH*4];
  bit slot_rel_sent[CH*4];
  int auto_release;  // cycles after REAL when the gap model releases, 0 never
  int gap_rel_req;  // {channel, slot} the test releases next, -1 none
  int rng_watch;  // channel whose range events are checked one by one, -1 none
  int forces;
  int overflow_events;
  int drop_events;  // every hold_event count but RANGES_RELEASED
  int released_events;

  // lines
  int line_q[L][$];  // packet ids waiting per line
  int line_cur[L];
  int line_beat[L];
  int line_wait[L];
  typedef struct {
    longint at;
    int id;
  } timed_t;
  timed_t res_q[L][$];
  timed_t admit_q[L][$];

  // candidates and grants
  bit cand_taken;
  longint grant_at;
  int grant_id;
  bit grant_release;
  int grant_ch;
  bit [1:0] grant_action;
  longint grant_seq;
  int grant_skip;
  int grant_flags;
  int cand_ready_pct;
  int cand_wait_id;  // packet whose offer must transfer two cycles before its check, -1 none

  // Wake sync: the last hold lane beat of a packet of wake_ch waits until an offer of the
  // channel transfers, and is taken wake_k cycles after it, so the arb_wake of the lane count
  // comes between the offer and its answer (0) or with the answer (1).
  int wake_ch;  // -1 off
  int wake_k;
  bit wake_start_only;  // only a start offer
  bit wake_good_only;  // only an offer whose check has passed
  longint wake_beat_at;  // cycle the held beat is taken, -1 while the offer waits
  longint wake_armed_at;
  int wake_syncs;

  // Offer sync: the predicted SHADOW offer of offer_ch (a packet overlapping the pending winner)
  // transfers offer_delta cycles after the decision of line packet offer_dec_id.
  int offer_ch;  // -1 off
  int offer_dec_id;  // -1 while the offer waits for the test to send the packet
  bit offer_waiting;
  int offer_delta;
  longint offer_at;
  longint offer_armed_at;
  int offer_syncs;
  int beat_ready_pct;

  // hold lane
  typedef struct {
    int id;
    longint seq;
    int skip;
    int flags;
    bit open_check;
  } rel_t;
  rel_t rel_q[$];  // granted, waiting for their decision and beats on the hold lane
  rel_t lane_dec_q[$];  // decisions seen, paired with beats in order
  bit [63:0] lane_beats[$];
  int lane_admit_q[$];
  int lane_pending_check[$];

  longint cycle;
  int errors;
  int checks;
  int released_packets;
  string test_name;
  string res_path;
  int unsigned rng_state;
  longint max_cycles;
  int next_id;

  // RANDOM
  function automatic int unsigned rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int unsigned urand(int unsigned n);
    if (n == 0) return 0;
    return rnd() % n;
  endfunction

  // SEQUENCE FIELD
  function automatic bit [63:0] seq_mask(int ch);
    return (seq_w[ch] >= 8) ? 64'hFFFF_FFFF_FFFF_FFFF : (64'd1 << (8 * seq_w[ch])) - 64'd1;
  endfunction

  function automatic bit [63:0] field(int ch, longint value);
    return (64'(value) + 64'(seq_base[ch])) & seq_mask(ch);
  endfunction

  // The reference sequence nearest to near whose field is value, by the serial compare.
  function automatic longint unfield(int ch, bit [63:0] value, longint near);
    bit [63:0] diff;
    diff = (value - field(ch, near)) & seq_mask(ch);
    if (seq_w[ch] < 8 && diff >= (64'd1 << (8 * seq_w[ch] - 1))) diff = diff - (64'd1 << (8 * seq_w[ch]));
    return near + longint'(diff);
  endfunction

  // Moves the reference sequences of a quiet channel down by k, with the same fields on the
  // ports, so an 8-byte reference can walk more than half its space.
  function automatic void rebase(int ch, longint k);
    expect_seq[ch] -= k;
    sink_next[ch] -= k;
    pw_d[ch] -= k;
    seq_base[ch] += k;
    for (int i = 0; i < pk.size(); i++)
      if (pk[i].channel == ch) begin
        pk[i].s -= k;
        pk[i].first -= k;
      end
    for (int i = ch * 4; i < ch * 4 + 4; i++) begin
      slot_first[i] -= k;
      slot_end[i] -= k;
    end
  endfunction

  function automatic void fail(string msg);
    errors++;
    if (errors <= 30) $display("ERROR cycle %0d: %s", cycle, msg);
  endfunction

  function automatic int find_handle(int handle);
    for (int i = pk.size() - 1; i >= 0; i--) if (pk[i].live && pk[i].handle == handle) return i;
    return -1;
  endfunction

  // REFERENCE: RANGES OF A CHANNEL
  // Held packets that passed their check bound the ranges, from E upwards.
  function automatic void ranges_of(int ch, ref longint firsts[$], ref longint ends[$]);
    int order[$];
    longint cur;
    firsts.delete();
    ends.delete();
    for (int i = 0; i < pk.size(); i++)
      if (pk[i].live && pk[i].channel == ch && pk[i].action != DIRECT && pk[i].action != SHADOW &&
          pk[i].checked && !pk[i].check_bad && !pk[i].new_session)
        order.push_back(i);
    // Sorted by hand, because Verilator compared the longint key of sort() with as 32 bits.
    for (int a = 1; a < order.size(); a++)
      for (int b = a; b > 0 && pk[order[b]].first < pk[order[b-1]].first; b--) begin
        int keep;
        keep = order[b];
        order[b] = order[b-1];
        order[b-1] = keep;
      end
    cur = expect_seq[ch];
    foreach (order[k]) begin
      int i;
      i = order[k];
      if (pk[i].first > cur) begin
        firsts.push_back(cur);
        ends.push_back(pk[i].first);
      end
      if (pk[i].s + pk[i].c > cur) cur = pk[i].s + pk[i].c;
    end
  endfunction

  // Compares the real ranges reported on rng with the reference.
  function automatic void check_ranges(int ch);
    longint firsts[$];
    longint ends[$];
    int seen;
    if (fifth_seen[ch]) return;
    ranges_of(ch, firsts, ends);
    seen = 0;
    checks++;
    for (int k = 0; k < 4; k++) if (slot_real[ch*4+k]) seen++;
    if (seen != firsts.size())
      fail($sformatf("ch %0d: %0d real ranges reported, reference has %0d", ch, seen, firsts.size()));
    foreach (firsts[r]) begin
      bit found;
      found = 0;
      for (int k = 0; k < 4; k++)
        if (slot_real[ch*4+k] && slot_first[ch*4+k] == firsts[r] && slot_end[ch*4+k] == ends[r]) found = 1;
      if (!found) fail($sformatf("ch %0d: range [%0d,%0d) not reported", ch, firsts[r], ends[r]));
    end
  endfunction

  // SINK
  function automatic void deliver(int ch, longint seq, longint last_end, bit gap, bit session = 0);
    checks++;
    if (session) sink_next[ch] = seq;
    if (loss_check && gap && seq > sink_next[ch]) account_gap(ch, sink_next[ch], seq);
    if (seq != sink_next[ch] && !(gap && seq > sink_next[ch]))
      fail($sformatf("ch %0d: delivery from %0d, sink expects %0d (gap flag %0d)", ch, seq, sink_next[ch], gap));
    if (seq < sink_next[ch]) fail($sformatf("ch %0d: messages from %0d delivered twice", ch, seq));
    if (gap) gaps_seen++;
    delivered[ch] += int'(last_end - seq);
    sink_next[ch] = last_end;
  endfunction

  // Messages skipped by a gap release must have had no good kept copy whose check passed well
  // before the release. Anything else is a loss that no counter shows.
  function automatic void account_gap(int ch, longint first, longint last_end);
    checks++;
    skipped_messages += int'(last_end - first);
    if (fifth_seen[ch]) return;
    for (int i = 0; i < pk.size(); i++)
      if (pk[i].channel == ch && pk[i].kept && pk[i].checked && !pk[i].check_bad && !pk[i].expect_drop &&
          !pk[i].may_drop &&
          pk[i].checked_at + 30 < gap_set_at[ch] && pk[i].s < last_end && pk[i].s + pk[i].c > first)
        fail($sformatf("ch %0d: gap over [%0d,%0d) skips the good kept copy [%0d,%0d), checked at %0d",
                       ch, first, last_end, pk[i].s, pk[i].s + pk[i].c, pk[i].checked_at));
  endfunction

  // A kept packet of the current session: a held packet with its check open or messages
  // beyond E, a shadow of a pending winner, or a release not yet decided on the hold lane.
  // A held packet wholly behind E is discarded at its next offer, so it is left out.
  function automatic bit busy_ref(int ch);
    foreach (rel_q[r]) if (pk[rel_q[r].id].channel == ch) return 1;
    for (int i = 0; i < pk.size(); i++)
      if (pk[i].live && pk[i].channel == ch && !pk[i].new_session && !pk[i].may_drop) begin
        if (pk[i].action == HOLD && (!pk[i].checked || pk[i].s + pk[i].c > expect_seq[ch])) return 1;
        if (pk[i].action == SHADOW && pw[ch]) return 1;
      end
    return 0;
  endfunction

  function automatic void check_busy();
    checks++;
    for (int c = 0; c < CH; c++)
      if (hold_chan_busy[c] !== busy_ref(c) && !may_drop_live(c) && !fifth_seen[c])
        fail($sformatf("ch %0d: hold_chan_busy %0d, reference %0d", c, hold_chan_busy[c], busy_ref(c)));
  endfunction

  // A packet that may have been dropped for a fifth segment leaves busy open either way.
  function automatic bit may_drop_live(int ch);
    for (int i = 0; i < pk.size(); i++)
      if (pk[i].live && pk[i].channel == ch && pk[i].may_drop) return 1;
    return 0;
  endfunction

  function automatic void wake(int ch);
    wake_next[ch] = 1;
  endfunction

  // A handle given out again was freed inside hold. That is right only for a packet whose
  // messages were all delivered already (a duplicate of held or delivered data).
  function automatic void retire_handle(int handle);
    for (int i = 0; i < pk.size(); i++)
      if (pk[i].live && pk[i].handle == handle) begin
        if (pk[i].s + pk[i].c > expect_seq[pk[i].channel] && pk[i].checked && !pk[i].check_bad &&
            !pk[i].in_lane && !pk[i].dup_copy && !pk[i].may_drop && !fifth_seen[pk[i].channel])
          fail($sformatf("ch %0d: held packet [%0d,%0d) freed before delivery (E %0d)", pk[i].channel,
                         pk[i].s, pk[i].s + pk[i].c, expect_seq[pk[i].channel]));
        pk[i].live = 0;
      end
  endfunction

  // ARBITER: LINE DECISION
  bit same_lane;  // a line may queue direct packets behind its own lane's packets of the channel
  bit winner_always;  // every line decision of a channel with a pending winner names it

  function automatic bit [1:0] decide(int id, ref int winner);
    int ch;
    longint s;
    longint e;
    ch = pk[id].channel;
    s = pk[id].s;
    e = s + pk[id].c;
    winner = 0;
    pk[id].new_session = 0;
    if (nostate[ch]) begin
      // Any session is taken, and the packet is a first packet from its first message. One
      // that cannot go direct is held and promoted with its check open.
      nostate[ch] = 0;
      sess_cur[ch] = pk[id].session;
      sess_wait[ch] = -1;
      draining[ch] = 0;
      first_next[ch] = 1;
      expect_seq[ch] = s;
      if (!(in_lanes[ch] == 0 || (same_lane && lane_of[ch] == pk[id].line))) begin
        expect_seq[ch] = e;
        promo[ch] = 1;
        pk[id].promoted = 1;
        pk[id].former_shadow = 1;
        return HOLD;
      end
    end
    if (pk[id].session != sess_cur[ch] || draining[ch]) begin
      if (pk[id].session == sess_prev[ch] && !(draining[ch] && pk[id].session == sess_cur[ch]))
        return DISCARD;
      if (draining[ch] && pk[id].session != sess_cur[ch]) return DISCARD;
      if (!draining[ch] && sess_wait[ch] >= 0 && sess_wait[ch] != pk[id].session) return DISCARD;
      if (!draining[ch]) sess_wait[ch] = pk[id].session;
      pk[id].new_session = 1;
      return HOLD;
    end
    if (promo[ch]) return HOLD;
    if (s <= expect_seq[ch] && expect_seq[ch] < e && !pw[ch] && !beat[ch] &&
        (in_lanes[ch] == 0 || (same_lane && lane_of[ch] == pk[id].line))) begin
      // Until a diversion's E write only its own lane takes direct packets of the channel.
      if (write_pending[ch] && pk[write_id[ch]].line != pk[id].line) return HOLD;
      return DIRECT;
    end
    if (e <= expect_seq[ch]) begin
      if (pw[ch] && e > pw_d[ch]) begin
        winner = pk[pw_id[ch]].handle;
        return SHADOW;
      end
      if (beat[ch] && e > beat_d[ch]) return HOLD;
      return DISCARD;
    end
    return HOLD;
  endfunction

  // LINES
  task automatic drive_lines();
    src_beat_valid = '0;
    arb_dec_valid = '0;
    arb_res_valid = '0;
    msg_admit_valid = '0;
    msg_admit_divert = '0;

    // Delayed E writes of diversions
    for (int c = 0; c < CH; c++)
      if (write_pending[c] && write_at[c] <= cycle) begin
        write_pending[c] = 0;
        divert_write(write_id[c]);
      end

    // Frame checks of every line come first, because the arbiter applies a check before
    // the decisions of its cycle.
    for (int l = 0; l < L; l++) begin
      if (res_q[l].size() > 0 && res_q[l][0].at <= cycle) begin
        int id;
        id = res_q[l].pop_front().id;
        pk[id].checked = 1;
        pk[id].checked_at = cycle;
        if (trace)
          $display("%0d: line %0d check ch %0d [%0d,%0d) bad %0d", cycle, l, pk[id].channel, pk[id].s,
                   pk[id].s + pk[id].c, pk[id].bad);
        pk[id].check_bad = pk[id].bad;
        if (pk[id].promoted) begin
          pk[id].promoted = 0;
          if (pk[id].bad && pk[id].live) begin
            pk[id].live = 0;
            promotion_left(pk[id].channel);
          end
        end
        if (pk[id].action != DISCARD) begin
          arb_res_valid[l] = 1;
          arb_res_bad[l] = pk[id].bad;
          arb_res_handle[l*10+:10] = 10'(pk[id].handle);
        end
        if (!pk[id].was_direct && !pk[id].bad && pk[id].live && pk[id].action == HOLD &&
            !pk[id].new_session) begin
          if (held_copy(id)) pk[id].dup_copy = 1;
          else if (segment_limit && fifth_segment(id)) begin
            // Parked or dropped, the reference cannot tell which, so the channel's ranges,
            // gaps and frees are no longer compared.
            pk[id].may_drop = 1;
            fifth_seen[pk[id].channel] = 1;
          end
          far_placement(id);
        end
        if (pk[id].was_direct) check_winner(id);
        else if (pk[id].bad && pk[id].live) pk[id].live = 0;
        else if (pk[id].expect_drop) pk[id].live = 0;
        if (pk[id].new_session && pk[id].action == HOLD) session_check(id);
      end
    end

    for (int l = 0; l < L; l++) begin
      // admission reports of direct packets
      if (admit_q[l].size() > 0 && admit_q[l][0].at <= cycle) begin
        int id;
        id = admit_q[l].pop_front().id;
        if (unreported[l].size() == 0 || unreported[l][0] != id)
          fail($sformatf("line %0d: admission report out of order", l));
        else void'(unreported[l].pop_front());
        last_admit_at[l] = cycle;
        if (trace)
          $display("%0d: lane %0d reports ch %0d [%0d,%0d)", cycle, l, pk[id].channel, pk[id].s,
                   pk[id].s + pk[id].c);
        msg_admit_valid[l] = 1;
        msg_admit_channel[l*6+:6] = 6'(pk[id].channel);
        if (mark_valid[l][pk[id].channel] && mark_epoch[l][pk[id].channel] == pk[id].epoch) begin
          msg_admit_divert[l] = 1;
          msg_admit_index[l*16+:16] = 16'(pk[id].skip);
          follow(id, l);
        end else if (pk[id].divert >= 0) begin
          // No message below the skip was offered to the lane, so none can be diverted.
          if (pk[id].divert < pk[id].skip) pk[id].divert = pk[id].skip;
          msg_admit_divert[l] = 1;
          msg_admit_index[l*16+:16] = 16'(pk[id].divert);
          mark_valid[l][pk[id].channel] = 1;
          mark_epoch[l][pk[id].channel] = pk[id].epoch;
          lead_id[l][pk[id].channel] = id;
          lead_write_at[l][pk[id].channel] = 64'h7fff_ffff_ffff_ffff;
          divert(id);
        end else begin
          mark_valid[l][pk[id].channel] = 0;
          msg_admit_index[l*16+:16] = 16'(pk[id].c);
          pk[id].live = 0;
        end
        pk[id].lane_end = 1;
        try_leave(id);
      end

      // beats
      if (line_wait[l] > 0) begin
        line_wait[l]--;
      end else if (line_cur[l] < 0 && line_q[l].size() > 0) begin
        line_cur[l] = line_q[l].pop_front();
        line_beat[l] = 0;
      end
      if (line_cur[l] >= 0 && line_wait[l] == 0 && cycle % 2 == 0) begin
        int id;
        int b;
        id = line_cur[l];
        b = line_beat[l];
        src_beat_valid[l] = 1;
        src_beat_data[l*64+:64] = pk[id].data[b];
        src_beat_first[l] = b == 0;
        src_beat_last[l] = b == pk[id].beats - 1;
        src_beat_keep[l*8+:8] = (b == pk[id].beats - 1) ? pk[id].last_keep : 8'hFF;
        if (b == 1) line_decide(l, id);
        line_beat[l]++;
        if (line_beat[l] == pk[id].beats) begin
          timed_t t;
          pk[id].ended_at = cycle;
          t.at = cycle + 2;
          t.id = id;
          res_q[l].push_back(t);
          line_cur[l] = -1;
          line_wait[l] = line_gap;
        end
      end
    end
  endtask

  // A source keeps 4 direct packets without their admission report in its queue and one in
  // its register. With all five waiting, hold lowers the ready handle of the source.
  function automatic bit admit_room(int l);
    return !(unreported[l].size() >= 5 && newest_kept[l] == unreported[l][$]);
  endfunction

  task automatic line_decide(int l, int id);
    int winner;
    bit [1:0] action;
    bit room;
    bit settling;
    longint half;
    int ch;
    ch = pk[id].channel;
    half = longint'(1) << (8 * seq_w[ch] - 1);
    if (seq_w[ch] < 8 && (pk[id].s + pk[id].c - expect_seq[ch] >= half || expect_seq[ch] - pk[id].s > half))
      fail($sformatf("ch %0d: [%0d,%0d) lies half the sequence space or more from E %0d", ch, pk[id].s,
                     pk[id].s + pk[id].c, expect_seq[ch]));
    room = admit_room(l);
    settling = cycle - last_admit_at[l] <= 4;
    checks++;
    if (!room && hold_hdl_valid[l] === 1'b1 && !settling)
      fail($sformatf("line %0d: ready handle with %0d direct packets waiting for their reports", l,
                     unreported[l].size()));
    if (unreported[l].size() > 5)
      fail($sformatf("line %0d: %0d direct packets waiting for their reports", l, unreported[l].size()));
    winner = 0;
    if (hold_hdl_valid[l] === 1'b1) begin
      action = decide(id, winner);
    end else begin
      action = DISCARD;
      if (room && !settling) fail($sformatf("line %0d: no ready handle", l));
      hold_drops++;
      if (trace) $display("%0d: line %0d has no ready handle, ch %0d [%0d,%0d) lost", cycle, l, ch,
                          pk[id].s, pk[id].s + pk[id].c);
    end
    pk[id].action = action;
    pk[id].first = pk[id].s;
    pk[id].decided_at = cycle;
    if (trace)
      $display("%0d: line %0d decides ch %0d [%0d,%0d) session %0d action %0d handle %0d", cycle, l,
               ch, pk[id].s, pk[id].s + pk[id].c, pk[id].session, action, hold_hdl_handle[l*10+:10]);
    arb_dec_valid[l] = 1;
    arb_dec_action[l*2+:2] = action;
    arb_dec_handle[l*10+:10] = hold_hdl_handle[l*10+:10];
    arb_dec_channel[l*6+:6] = 6'(ch);
    arb_dec_seq[l*64+:64] = field(ch, pk[id].s);
    arb_dec_skip[l*16+:16] = 0;
    arb_dec_count[l*16+:16] = 16'(pk[id].c);
    arb_dec_plen[l*11+:11] = 11'(pk[id].beats * 8);
    arb_dec_poff[l*3+:3] = 0;
    arb_dec_moff[l*8+:8] = 20;
    arb_dec_lenfmt[l*4+:4] = 4'd2;
    arb_dec_seqw[l*4+:4] = 4'(seq_w[ch]);
    arb_dec_time[l*64+:64] = pk[id].stamp;
    arb_dec_flags[l*3+:3] = {l == 3, pk[id].new_session && action == HOLD, 1'b0};
    arb_dec_winner[l*10+:10] = 10'(winner);
    arb_dec_first[l] = action == HOLD && pk[id].promoted;
    // The winner field is free for other actions, and may name the pending winner.
    if (winner_always && pw[ch] && action != SHADOW) arb_dec_winner[l*10+:10] = 10'(pk[pw_id[ch]].handle);
    if (action == HOLD && !pk[id].new_session) busy_due[ch] = cycle + 3;
    if (action != DISCARD) begin
      retire_handle(hold_hdl_handle[l*10+:10]);
      pk[id].handle = hold_hdl_handle[l*10+:10];
      pk[id].live = 1;
      newest_kept[l] = id;
      pk[id].kept = 1;
      pk[id].lose_expected = store_exhausted;
      pk[id].shadowed = action == SHADOW;
    end
    if (action == DIRECT) begin
      timed_t t;
      longint e;
      e = pk[id].s + pk[id].c;
      arb_dec_seq[l*64+:64] = field(ch, expect_seq[ch]);
      arb_dec_skip[l*16+:16] = 16'(expect_seq[ch] - pk[id].s);
      arb_dec_flags[l*3+:3] = {l == 3, first_next[ch], gap_next[ch] && !first_next[ch]};
      pk[id].skip = int'(expect_seq[ch] - pk[id].s);
      pk[id].epoch = epoch[ch];
      pk[id].decided_at = cycle;
      deliver(ch, expect_seq[ch], e, gap_next[ch] && !first_next[ch], first_next[ch]);
      gap_next[ch] = 0;
      pw_first[ch] = first_next[ch];
      first_next[ch] = 0;
      pw[ch] = 1;
      pw_id[ch] = id;
      pw_d[ch] = expect_seq[ch];
      expect_seq[ch] = e;
      in_lanes[ch]++;
      lane_of[ch] = l;
      pk[id].in_lane = 1;
      pk[id].was_direct = 1;
      wake(ch);
      t.at = cycle + pk[id].admit_delay;
      t.id = id;
      admit_q[l].push_back(t);
      unreported[l].push_back(id);
    end
  endtask

  function automatic void try_leave(int id);
    if (pk[id].in_lane && pk[id].lane_end && pk[id].checked) begin
      pk[id].in_lane = 0;
      in_lanes[pk[id].channel]--;
      wake(pk[id].channel);
    end
  endfunction

  // A held packet whose messages beyond E are all held already is a second copy of held data,
  // which hold frees at placement. The other copy can leave its segment before that placement,
  // so hold may also keep it, and the model accepts both.
  function automatic bit held_copy(int id);
    int ch;
    longint cur;
    longint last_end;
    bit grew;
    ch = pk[id].channel;
    cur = (pk[id].first > expect_seq[ch]) ? pk[id].first : expect_seq[ch];
    last_end = pk[id].s + pk[id].c;
    grew = 1;
    while (cur < last_end && grew) begin
      grew = 0;
      for (int i = 0; i < pk.size(); i++)
        if (i != id && pk[i].live && pk[i].channel == ch && pk[i].action == HOLD && pk[i].checked &&
            !pk[i].check_bad && !pk[i].new_session && pk[i].first <= cur && pk[i].s + pk[i].c > cur) begin
          cur = pk[i].s + pk[i].c;
          grew = 1;
          // Which of two copies placed close together hold keeps depends on its pipeline.
          if (cycle - pk[i].checked_at <= 8 && cur >= last_end) pk[i].dup_copy = 1;
        end
    end
    if (cur >= last_end && last_end > expect_seq[ch] && trace)
      $display("%0d: ch %0d [%0d,%0d) is held already, freed at placement", cycle, ch, pk[id].s, last_end);
    return cur >= last_end && last_end > expect_seq[ch];
  endfunction

  // A held packet that touches none of the channel's four segments would need a fifth, so
  // hold drops it at placement. Segments are the runs of held packets with no hole between.
  function automatic bit fifth_segment(int id);
    int ch;
    int order[$];
    int runs;
    longint run_first;
    longint run_end;
    bit touched;
    ch = pk[id].channel;
    for (int i = 0; i < pk.size(); i++)
      if (i != id && pk[i].live && pk[i].channel == ch && pk[i].action == HOLD && pk[i].checked &&
          !pk[i].check_bad && !pk[i].new_session && pk[i].s + pk[i].c > expect_seq[ch])
        order.push_back(i);
    for (int a = 1; a < order.size(); a++)
      for (int b = a; b > 0 && pk[order[b]].first < pk[order[b-1]].first; b--) begin
        int keep;
        keep = order[b];
        order[b] = order[b-1];
        order[b-1] = keep;
      end
    runs = 0;
    touched = 0;
    foreach (order[k]) begin
      int i;
      i = order[k];
      if (k == 0 || pk[i].first > run_end) begin
        if (k > 0 && pk[id].first <= run_end && pk[id].s + pk[id].c >= run_first) touched = 1;
        runs++;
        run_first = pk[i].first;
        run_end = pk[i].s + pk[i].c;
      end else if (pk[i].s + pk[i].c > run_end) begin
        run_end = pk[i].s + pk[i].c;
      end
    end
    if (runs > 0 && pk[id].first <= run_end && pk[id].s + pk[id].c >= run_first) touched = 1;
    if (!touched && runs >= 4 && trace)
      $display("%0d: ch %0d [%0d,%0d) needs a fifth segment, drop expected", cycle, ch, pk[id].s,
               pk[id].s + pk[id].c);
    return !touched && runs >= 4;
  endfunction

  // A held packet placed with its end a quarter of the sequence space or more ahead of E (and
  // less than half) forces a release of the channel's oldest real range.
  function automatic void far_placement(int id);
    int ch;
    bit [63:0] ahead;
    bit [63:0] quarter;
    ch = pk[id].channel;
    ahead = field(ch, pk[id].s + pk[id].c) - field(ch, expect_seq[ch]);
    ahead = ahead & seq_mask(ch);
    quarter = 64'd1 << (8 * seq_w[ch] - 2);
    if (ahead >= quarter && ahead < 2 * quarter) begin
      force_due[ch]++;
      if (trace) $display("%0d: ch %0d [%0d,%0d) placed %0d ahead of E %0d, force expected", cycle, ch,
                          pk[id].s, pk[id].s + pk[id].c, ahead, expect_seq[ch]);
    end
  endfunction

  // A direct packet's check. A bad one returns E to d, its messages are cancelled, and its
  // shadows whose check is open or good become held packets. A good one frees the shadows.
  function automatic void check_winner(int id);
    int ch;
    ch = pk[id].channel;
    if (pw[ch] && pw_id[ch] == id) begin
      pw[ch] = 0;
      if (pk[id].bad) begin
        // A failed first packet leaves E at its end when it has shadows to promote.
        if (!pw_first[ch]) expect_seq[ch] = pw_d[ch];
        sink_next[ch] = pw_d[ch];
        rollback_at[ch] = cycle;
        cancels++;
      end
      for (int i = 0; i < pk.size(); i++)
        if (pk[i].live && pk[i].channel == ch && pk[i].action == SHADOW) begin
          // The store's loss of a shadow must be reported before its winner resolves.
          if (pk[i].lose_expected && pk[i].lost_reports == 0 && pk[i].ended_at >= 0 &&
              cycle - pk[i].ended_at > 40 && !(pk[i].checked && pk[i].check_bad))
            fail($sformatf("ch %0d: shadow [%0d,%0d) with handle %0d found no page and was not reported by its winner's check",
                           ch, pk[i].s, pk[i].s + pk[i].c, pk[i].handle));
          if (pk[id].bad && !(pk[i].checked && pk[i].check_bad)) begin
            pk[i].action = HOLD;
            pk[i].former_shadow = 1;
            if (pw_first[ch]) begin
              promo[ch] = 1;
              pk[i].promoted = !pk[i].checked;
            end
          end else begin
            pk[i].live = 0;
            pk[i].freed_shadow = !pk[id].bad;
            pk[i].freed_at = cycle;
          end
        end
      wake(ch);
    end
    if (pk[id].bad) pk[id].live = 0;
    if (pk[id].bad && pw_first[ch] && !promo[ch]) begin
      // no shadow kept, so the channel has no state until its next first packet
      expect_seq[ch] = pw_d[ch];
      first_next[ch] = 1;
      nostate[ch] = 1;
    end
    try_leave(id);
  endfunction

  // A promoted shadow failed or was given up by hold. With no promoted shadow left the
  // promotion ends and the channel returns to no state.
  function automatic void promotion_left(int ch);
    if (!promo[ch]) return;
    for (int i = 0; i < pk.size(); i++)
      if (pk[i].live && pk[i].channel == ch && pk[i].former_shadow && pk[i].action == HOLD) return;
    if (trace) $display("%0d: ch %0d has no promoted shadow left and returns to no state", cycle, ch);
    promo[ch] = 0;
    nostate[ch] = 1;
    first_next[ch] = 1;
  endfunction

  // HOLD_SHADOW_LOST: the shadow must be one that found no page, reported once and not
  // after its own bad check or its winner's good check, and its handle stays out of the
  // ready handles until its own check. The arbiter drops it from its winner's shadows, and a
  // promoted one counts as failed.
  function automatic void observe_lost();
    int id;
    int ch;
    for (int k = lost_wait.size() - 1; k >= 0; k--) begin
      id = lost_wait[k];
      if (pk[id].checked && pk[id].checked_at < cycle) begin
        lost_wait.delete(k);
        continue;
      end
      for (int g = 0; g < S; g++)
        if (hold_hdl_valid[g] === 1'b1 && int'(hold_hdl_handle[g*10+:10]) == pk[id].handle)
          fail($sformatf("ch %0d: handle %0d of a reported shadow is ready for source %0d before its check",
                         pk[id].channel, pk[id].handle, g));
    end
    if (hold_shadow_lost_valid !== 1'b1) return;
    lost_reports++;
    checks++;
    id = -1;
    for (int i = pk.size() - 1; i >= 0; i--)
      if (pk[i].kept && pk[i].handle == int'(hold_shadow_lost_handle)) begin
        id = i;
        break;
      end
    if (trace) $display("%0d: shadow lost, handle %0d", cycle, hold_shadow_lost_handle);
    // A first packet held for a promotion is reported like a former shadow.
    if (id < 0 || !(pk[id].shadowed || pk[id].former_shadow)) begin
      fail($sformatf("shadow lost report of handle %0d, which holds no shadow", hold_shadow_lost_handle));
      return;
    end
    ch = pk[id].channel;
    if (int'(hold_shadow_lost_channel) != ch)
      fail($sformatf("ch %0d: shadow lost report of handle %0d names channel %0d", ch, pk[id].handle,
                     hold_shadow_lost_channel));
    pk[id].lost_reports++;
    if (!pk[id].lose_expected)
      fail($sformatf("ch %0d: shadow [%0d,%0d) reported lost, but the store had room for it", ch, pk[id].s,
                     pk[id].s + pk[id].c));
    if (pk[id].lost_reports > 1)
      fail($sformatf("ch %0d: shadow [%0d,%0d) reported lost %0d times", ch, pk[id].s, pk[id].s + pk[id].c,
                     pk[id].lost_reports));
    // A report registered as hold takes the check shows up to two cycles after it.
    if (pk[id].checked && pk[id].check_bad && pk[id].checked_at < cycle - 2)
      fail($sformatf("ch %0d: shadow [%0d,%0d) reported lost after its own bad check at %0d", ch, pk[id].s,
                     pk[id].s + pk[id].c, pk[id].checked_at));
    if (pk[id].freed_at >= 0 && pk[id].freed_at < cycle - 2)
      fail($sformatf("ch %0d: shadow [%0d,%0d) reported lost after its winner passed at %0d", ch, pk[id].s,
                     pk[id].s + pk[id].c, pk[id].freed_at));
    if (!pk[id].checked || pk[id].checked_at == cycle) lost_wait.push_back(id);
    if (!pk[id].live || pk[id].lost) return;
    pk[id].lost = 1;
    pk[id].live = 0;
    if (pk[id].action == HOLD && pk[id].former_shadow && promo[ch]) begin
      pk[id].promoted = 0;
      promotion_left(ch);
    end
  endfunction

  // A heartbeat beyond E moves E and is the pending winner until its check.
  function automatic void beat_move(int ch, longint s);
    beat[ch] = 1;
    beat_d[ch] = expect_seq[ch];
    beat_gap[ch] = gap_next[ch];
    expect_seq[ch] = s;
    gap_next[ch] = 1;
    wake(ch);
  endfunction

  function automatic void beat_check(int ch, bit bad);
    beat[ch] = 0;
    if (bad) begin
      expect_seq[ch] = beat_d[ch];
      gap_next[ch] = beat_gap[ch];
      rollback_at[ch] = cycle;
    end
    wake(ch);
  endfunction

  // The first good check of a waiting session commits the switch. When every packet of the
  // waiting session has failed, the channel forgets it.
  function automatic void session_check(int id);
    int ch;
    bit left;
    ch = pk[id].channel;
    if (draining[ch] || pk[id].session != sess_wait[ch]) return;
    if (!pk[id].bad) begin
      sess_prev[ch] = sess_cur[ch];
      sess_cur[ch] = sess_wait[ch];
      sess_wait[ch] = -1;
      draining[ch] = 1;
      wake(ch);
      return;
    end
    left = 0;
    for (int i = 0; i < pk.size(); i++)
      if (pk[i].live && pk[i].channel == ch && pk[i].new_session && pk[i].session == sess_wait[ch])
        left = 1;
    if (!left) sess_wait[ch] = -1;
  endfunction

  // The rest of a diverted packet stays in hold from its first undelivered message, and the
  // winner record now ends there.
  function automatic void divert(int id);
    int ch;
    ch = pk[id].channel;
    pk[id].first = pk[id].s + pk[id].divert;
    pk[id].action = HOLD;
    pk[id].live = 1;
    if (write_delay == 0) begin
      divert_write(id);
    end else begin
      write_pending[ch] = 1;
      write_at[ch] = cycle + write_delay;
      write_id[ch] = id;
    end
  endfunction

  function automatic void divert_write(int id);
    int ch;
    ch = pk[id].channel;
    if (trace) $display("%0d: ch %0d E written back to %0d", cycle, ch, pk[id].first);
    expect_seq[ch] = pk[id].first;
    sink_next[ch] = pk[id].first;
    rollback_at[ch] = cycle;
    if (lead_id[pk[id].line][ch] == id) lead_write_at[pk[id].line][ch] = cycle;
    epoch[ch] = !epoch[ch];
    wake(ch);
  endfunction

  // A follow packet was decided before the E write and is held whole from its skip. E is
  // not written for it. A follow report of a packet decided after that write comes from a
  // mark that outlived its epoch, and the arbiter applies it as a leading diversion.
  function automatic void follow(int id, int l);
    int ch;
    int lead;
    ch = pk[id].channel;
    lead = lead_id[l][ch];
    if (trace) $display("%0d: ch %0d follow diversion of [%0d,%0d) from %0d", cycle, ch,
                        pk[id].s, pk[id].s + pk[id].c, pk[id].s + pk[id].skip);
    pk[id].first = pk[id].s + pk[id].skip;
    pk[id].action = HOLD;
    pk[id].live = 1;
    pk[id].follow = 1;
    if (lead < 0 || pk[id].decided_at < pk[lead].decided_at ||
        pk[id].decided_at >= lead_write_at[l][ch]) begin
      pk[id].divert = pk[id].skip;
      lead_id[l][ch] = id;
      lead_write_at[l][ch] = 64'h7fff_ffff_ffff_ffff;
      divert(id);
    end
  endfunction

  // ARBITER: CANDIDATES
  task automatic arbiter_candidates();
    arb_grant_valid = 0;
    if (cand_taken && cycle == grant_at) begin
      arb_grant_valid = 1;
      arb_grant_action = grant_action;
      arb_grant_handle = 10'(grant_release ? 0 : pk[grant_id].handle);
      arb_grant_seq = field(grant_ch, grant_seq);
      arb_grant_skip = 16'(grant_skip);
      arb_grant_flags = 3'(grant_flags);
      arb_grant_winner = (grant_action == SHADOW) ? 10'(pk[pw_id[grant_ch]].handle) : 10'd0;
      cand_taken = 0;
    end
    hold_cand_ready = !cand_taken && urand(100) < cand_ready_pct;

    // A test can hold the port until a given packet is offered two cycles before its check.
    if (cand_wait_id >= 0) begin
      bit go;
      go = 0;
      for (int l = 0; l < L; l++)
        foreach (res_q[l][k]) if (res_q[l][k].id == cand_wait_id && res_q[l][k].at == cycle + 2) go = 1;
      go = go && hold_cand_valid === 1'b1 && hold_cand_release === 1'b0 &&
           int'(hold_cand_handle) == pk[cand_wait_id].handle;
      hold_cand_ready = !cand_taken && go;
      if (go) cand_wait_id = -1;
    end

    if (wake_ch >= 0 && wake_beat_at < 0 && wake_lane_busy() && hold_cand_valid === 1'b1 &&
        hold_cand_release === 1'b0 &&
        int'(hold_cand_channel) == wake_ch && (!wake_start_only || hold_cand_start === 1'b1) &&
        (!wake_good_only || hold_cand_good === 1'b1)) begin
      hold_cand_ready = 0;
      if (wake_beat_waiting() && !cand_taken) begin
        hold_cand_ready = 1;
        wake_beat_at = cycle + wake_k;
        wake_syncs++;
        if (trace) $display("%0d: wake sync ch %0d, last beat at %0d", cycle, wake_ch, wake_beat_at);
      end else if (cycle - wake_armed_at > 4000) begin
        fail($sformatf("ch %0d: wake sync found no hold lane beat waiting", wake_ch));
        wake_ch = -1;
      end
    end

    if (offer_ch >= 0 && hold_cand_valid === 1'b1 && hold_cand_release === 1'b0 &&
        int'(hold_cand_channel) == offer_ch && pw[offer_ch] &&
        int'(hold_cand_handle) != pk[pw_id[offer_ch]].handle) begin
      hold_cand_ready = 0;
      offer_waiting = 1;
      if (offer_dec_id >= 0 && offer_at < 0 && line_cur[pk[offer_dec_id].line] == offer_dec_id &&
          line_beat[pk[offer_dec_id].line] == 1 && cycle % 2 == 0)
        offer_at = cycle + 2 + offer_delta;
      if (offer_at >= 0 && cycle == offer_at && !cand_taken) begin
        hold_cand_ready = 1;
        offer_ch = -1;
        offer_syncs++;
        if (trace)
          $display("%0d: offer sync of handle %0d, winner from line %0d, decision of packet %0d at %0d", cycle,
                   hold_cand_handle, pk[pw_id[offer_ch]].line, offer_dec_id, cycle - offer_delta);
      end else if (cycle - offer_armed_at > 4000) begin
        fail("offer sync never met its decision");
        offer_ch = -1;
      end
    end
  endtask

  // A hold lane packet of the wake sync channel has been granted and not yet ended.
  function automatic bit wake_lane_busy();
    foreach (rel_q[r]) if (pk[rel_q[r].id].channel == wake_ch) return 1;
    foreach (lane_dec_q[r]) if (pk[lane_dec_q[r].id].channel == wake_ch) return 1;
    return 0;
  endfunction

  // The last beat of a hold lane packet of the wake sync channel waits for its ready.
  function automatic bit wake_beat_waiting();
    return hold_beat_valid === 1'b1 && hold_beat_last === 1'b1 && lane_dec_q.size() > 0 &&
           pk[lane_dec_q[0].id].channel == wake_ch;
  endfunction

  // Called when a candidate transfers. The grant follows two cycles later.
  function automatic void take_candidate();
    int ch;
    ch = hold_cand_channel;
    if (trace) $display("%0d: E %0d pw %0d lanes %0d", cycle, expect_seq[ch], pw[ch], in_lanes[ch]);
    cand_taken = 1;
    grant_at = cycle + 2;
    grant_ch = ch;
    grant_release = hold_cand_release;
    grant_skip = 0;
    grant_flags = 0;
    grant_seq = 0;
    checks++;
    if (write_pending[ch]) begin
      grant_action = HOLD;
      grant_id = 0;
      if (!hold_cand_release)
        for (int i = pk.size() - 1; i >= 0; i--)
          if (pk[i].handle == hold_cand_handle) begin
            grant_id = i;
            break;
          end
      return;
    end
    if (hold_cand_release && (promo[ch] || nostate[ch])) begin
      grant_action = HOLD;
      return;
    end
    if (hold_cand_release) begin
      longint firsts[$];
      longint ends[$];
      longint range_end;
      range_end = unfield(ch, hold_cand_seq, expect_seq[ch]);
      ranges_of(ch, firsts, ends);
      if (!fifth_seen[ch] && (firsts.size() == 0 || firsts[0] != expect_seq[ch] || ends[0] != range_end))
        fail($sformatf("ch %0d: release to %0d, reference head range %s", ch, range_end,
                       firsts.size() ? $sformatf("[%0d,%0d)", firsts[0], ends[0]) : "none"));
      if (pw[ch] || in_lanes[ch] > 0) begin
        grant_action = HOLD;
      end else begin
        grant_action = DIRECT;
        if (range_end > expect_seq[ch]) begin
          expect_seq[ch] = range_end;
          gap_next[ch] = 1;
          gap_set_at[ch] = cycle;
        end
        wake(ch);
      end
    end else begin
      int id;
      longint s;
      longint e;
      id = find_handle(hold_cand_handle);
      grant_id = id;

      // A good shadow that found the shadow table full was placed as a held packet behind E.
      // Once its winner has passed, its offer is discarded. When a diversion of the winner
      // has since moved E back below its end, it is a held copy like any other.
      if (id < 0)
        for (int i = pk.size() - 1; i >= 0; i--)
          if (pk[i].handle == hold_cand_handle && pk[i].freed_shadow) begin
            pk[i].freed_shadow = 0;
            grant_id = i;
            checks++;
            if (pk[i].s + pk[i].c <= expect_seq[ch]) begin
              grant_action = DISCARD;
              return;
            end
            if (rollback_at[ch] < pk[i].decided_at)
              fail($sformatf("ch %0d: freed shadow at %0d offered beyond E", ch, pk[i].s));
            pk[i].live = 1;
            pk[i].action = HOLD;
            id = i;
            break;
          end
      // An offer taken before its check arrived still shows with good 0. The arbiter no
      // longer knows that check, so it answers HOLD, and hold frees a bad packet.
      if (id < 0 && !hold_cand_good)
        for (int i = pk.size() - 1; i >= 0; i--)
          if (pk[i].handle == hold_cand_handle && pk[i].checked && pk[i].check_bad &&
              cycle - pk[i].checked_at <= 8) begin
            grant_id = i;
            grant_action = HOLD;
            return;
          end
      if (id < 0) begin
        fail($sformatf("ch %0d: offer of handle %0d that holds no packet", ch, hold_cand_handle));
        grant_action = DISCARD;
        return;
      end
      s = unfield(ch, hold_cand_seq, pk[id].s);
      e = pk[id].s + pk[id].c;
      if (hold_cand_channel != pk[id].channel || s != pk[id].first || hold_cand_count != e - s ||
          hold_cand_index != s - pk[id].s ||
          (hold_cand_good && !(pk[id].checked && !pk[id].check_bad)) ||
          (!hold_cand_good && pk[id].checked && cycle - pk[id].checked_at > 8) ||
          hold_cand_start !== pk[id].new_session || hold_cand_recovered !== (pk[id].line == 3))
        fail($sformatf("ch %0d: offer seq %0d count %0d index %0d good %0d, packet [%0d,%0d) first %0d checked %0d",
                       ch, s, hold_cand_count, hold_cand_index, hold_cand_good, pk[id].s, e,
                       pk[id].first, pk[id].checked));
      if (hold_cand_start === 1'b1) begin
        start_offer(id, s);
        return;
      end
      if (nostate[ch]) begin
        grant_action = DISCARD;
        pk[id].live = 0;
        return;
      end
      if (promo[ch]) begin
        promote_offer(id, s);
        return;
      end
      if (!hold_cand_good && pk[id].checked) begin
        grant_action = HOLD;
        return;
      end

      // E read by hold lags the arbiter by a cycle or two, and the arbiter answers HOLD.
      if (s > expect_seq[ch] && cycle - rollback_at[ch] > 8) fail($sformatf("ch %0d: packet at %0d offered beyond E %0d", ch, s, expect_seq[ch]));
      for (int i = 0; i < pk.size(); i++)
        if (i != id && pk[i].live && pk[i].channel == ch && pk[i].action == HOLD && pk[i].checked &&
            !pk[i].check_bad && !pk[i].dup_copy && !pk[i].may_drop && !fifth_seen[ch] && pk[i].first < s && pk[i].s + pk[i].c > expect_seq[ch] &&
            cycle - pk[i].checked_at > 8 && cycle - rollback_at[ch] > 8)
          fail($sformatf("ch %0d: packet at %0d offered before held packet at %0d", ch, s, pk[i].first));
      if (s <= expect_seq[ch] && expect_seq[ch] < e && !pw[ch] && !beat[ch] && in_lanes[ch] == 0) begin
        rel_t r;
        grant_action = DIRECT;
        grant_seq = expect_seq[ch];
        grant_skip = int'(expect_seq[ch] - pk[id].s);
        grant_flags = {pk[id].line == 3, 1'b0, gap_next[ch]};
        deliver(ch, expect_seq[ch], e, gap_next[ch]);
        gap_next[ch] = 0;
        if (!(pk[id].checked && !pk[id].check_bad)) begin
          pw[ch] = 1;
          pw_id[ch] = id;
          pw_d[ch] = expect_seq[ch];
        end
        expect_seq[ch] = e;
        in_lanes[ch]++;
        lane_of[ch] = 5;
        wake(ch);
        pk[id].action = DIRECT;
        pk[id].was_direct = !pk[id].checked;
        pk[id].in_lane = 1;
        pk[id].lane_end = 0;
        r.id = id;
        r.seq = grant_seq;
        r.skip = grant_skip;
        r.flags = grant_flags;
        r.open_check = !hold_cand_good;
        rel_q.push_back(r);
      end else if (e <= expect_seq[ch]) begin
        if (pw[ch] && e > pw_d[ch]) begin
          grant_action = SHADOW;
          pk[id].action = SHADOW;
          pk[id].shadowed = 1;
        end else if (beat[ch] && e > beat_d[ch]) begin
          grant_action = HOLD;
        end else begin
          grant_action = DISCARD;
          pk[id].live = 0;
        end
      end else begin
        grant_action = HOLD;
      end
    end
  endfunction

  // A start offer must be the lowest passed packet of the new session with no open one
  // below it, and comes only once no old packet is held. The arbiter releases it with the
  // session flag when no winner is pending and no packet of the channel is in the lanes.
  function automatic void start_offer(int id, longint first);
    int ch;
    rel_t r;
    ch = pk[id].channel;
    checks++;
    if (!draining[ch]) begin
      fail($sformatf("ch %0d: start offer with no switch draining", ch));
      grant_action = DISCARD;
      pk[id].live = 0;
      return;
    end
    if (busy_ref(ch)) fail($sformatf("ch %0d: start offer while old packets are held", ch));
    if (!hold_cand_good || !pk[id].checked || pk[id].check_bad)
      fail($sformatf("ch %0d: start offer of a packet whose check has not passed", ch));
    for (int i = 0; i < pk.size(); i++)
      if (i != id && pk[i].live && pk[i].channel == ch && pk[i].new_session && pk[i].s < pk[id].s &&
          !(pk[i].checked && pk[i].check_bad))
        fail($sformatf("ch %0d: start offer at %0d above new-session packet at %0d", ch, pk[id].s,
                       pk[i].s));
    if (pw[ch] || in_lanes[ch] > 0) begin
      grant_action = HOLD;
      return;
    end
    grant_action = DIRECT;
    grant_seq = first;
    grant_skip = int'(hold_cand_index);
    grant_flags = {pk[id].line == 3, 1'b1, 1'b0};
    deliver(ch, first, pk[id].s + pk[id].c, 0, 1);
    gap_next[ch] = 0;
    expect_seq[ch] = pk[id].s + pk[id].c;
    draining[ch] = 0;
    session_starts++;
    for (int i = 0; i < pk.size(); i++)
      if (pk[i].live && pk[i].channel == ch && pk[i].new_session) pk[i].new_session = 0;
    in_lanes[ch]++;
    lane_of[ch] = 5;
    wake(ch);
    pk[id].action = DIRECT;
    pk[id].was_direct = 0;
    pk[id].in_lane = 1;
    pk[id].lane_end = 0;
    r.id = id;
    r.seq = grant_seq;
    r.skip = grant_skip;
    r.flags = grant_flags;
    r.open_check = 0;
    rel_q.push_back(r);
  endfunction

  // During a promotion hold must offer the lowest former shadow first, from or behind E. A
  // passed one is granted as the first packet once no promoted shadow has its check open.
  function automatic void promote_offer(int id, longint first);
    int ch;
    bit open;
    rel_t r;
    ch = pk[id].channel;
    checks++;
    if (first > expect_seq[ch]) fail($sformatf("ch %0d: offer at %0d beyond E %0d during a promotion", ch, first, expect_seq[ch]));

    // Hold withholds the channel from a former shadow's good check until that packet is
    // placed. An offer that was on the port when hold took the check transfers in the cycle
    // of the check or the next, so it is excused, and the model still counts that shadow
    // as open for it.
    open = 0;
    for (int i = 0; i < pk.size(); i++)
      if (pk[i].live && pk[i].channel == ch && pk[i].former_shadow && pk[i].action == HOLD) begin
        if (pk[i].promoted || (pk[i].checked && pk[i].checked_at >= cycle - 1)) open = 1;
        else if (i != id && pk[i].checked && !pk[i].check_bad && pk[i].first < first)
          fail($sformatf("ch %0d: promotion offer at %0d above the former shadow at %0d, whose check passed at %0d",
                         ch, first, pk[i].first, pk[i].checked_at));
      end
    if (!hold_cand_good || pw[ch] || in_lanes[ch] > 0 || open || hold_cand_count == 0) begin
      grant_action = HOLD;
      return;
    end
    for (int i = 0; i < pk.size(); i++)
      if (i != id && pk[i].live && pk[i].channel == ch && pk[i].action == HOLD && pk[i].checked &&
          !pk[i].check_bad && pk[i].first < first && cycle - pk[i].checked_at > 8)
        fail($sformatf("ch %0d: promotion offer at %0d above held packet at %0d", ch, first, pk[i].first));
    grant_action = DIRECT;
    grant_seq = first;
    grant_skip = int'(hold_cand_index);
    grant_flags = {pk[id].line == 3, 1'b1, 1'b0};
    deliver(ch, first, pk[id].s + pk[id].c, 0, 1);
    gap_next[ch] = 0;
    expect_seq[ch] = pk[id].s + pk[id].c;
    promo[ch] = 0;
    promo_grants++;
    promo_granted_id[ch] = id;
    in_lanes[ch]++;
    lane_of[ch] = 5;
    wake(ch);
    pk[id].action = DIRECT;
    pk[id].was_direct = 0;
    pk[id].in_lane = 1;
    pk[id].lane_end = 0;
    r.id = id;
    r.seq = grant_seq;
    r.skip = grant_skip;
    r.flags = grant_flags;
    r.open_check = 0;
    rel_q.push_back(r);
  endfunction

  // HOLD LANE
  task automatic hold_lane();
    msg_admit_valid[5] = 0;
    if (lane_admit_q.size() > 0) begin
      int id;
      id = lane_admit_q.pop_front();
      msg_admit_valid[5] = 1;
      msg_admit_divert[5] = 0;
      msg_admit_index[5*16+:16] = 16'(pk[id].c);
      msg_admit_channel[5*6+:6] = 6'(pk[id].channel);
    end
    hold_beat_ready = urand(100) < beat_ready_pct;
    if (wake_ch >= 0 && wake_beat_waiting()) begin
      if (wake_beat_at < 0 || cycle < wake_beat_at) begin
        hold_beat_ready = 0;
        if (cycle - wake_armed_at > 4000) begin
          fail($sformatf("ch %0d: wake sync found no offer", wake_ch));
          wake_ch = -1;
        end
      end else begin
        hold_beat_ready = 1;
        wake_ch = -1;
      end
    end
  endtask

  function automatic void observe_lane();
    if (hold_dec_valid === 1'b1) begin
      rel_t r;
      int id;
      checks++;
      if (rel_q.size() == 0) begin
        fail("hold lane decision with no release granted");
      end else begin
        r = rel_q.pop_front();
        id = r.id;
        if (hold_dec_action !== DIRECT || hold_dec_channel !== 6'(pk[id].channel) ||
            hold_dec_seq !== field(pk[id].channel, r.seq) || hold_dec_skip !== 16'(r.skip) || hold_dec_flags !== 3'(r.flags) ||
            hold_dec_count !== 16'(pk[id].c) || hold_dec_time !== pk[id].stamp ||
            hold_dec_plen !== 11'(pk[id].beats * 8))
          fail($sformatf("hold lane decision ch %0d seq %0d skip %0d flags %0d count %0d, expected ch %0d seq %0d skip %0d flags %0d count %0d",
                         hold_dec_channel, hold_dec_seq, hold_dec_skip, hold_dec_flags, hold_dec_count,
                         pk[id].channel, r.seq, r.skip, r.flags, pk[id].c));
        if (lane_pending_check.size() != 0)
          fail($sformatf("ch %0d: hold lane decision before the check result of the one before",
                         pk[id].channel));
        lane_dec_q.push_back(r);
        lane_pending_check.push_back(id);
      end
    end
    if (hold_chk_valid === 1'b1) begin
      int id;
      checks++;
      if (lane_pending_check.size() == 0) fail("hold lane check result with no decision waiting");
      else begin
        id = lane_pending_check.pop_front();
        if (hold_chk_bad !== pk[id].bad || hold_chk_channel !== 6'(pk[id].channel))
          fail($sformatf("hold lane check bad %0d ch %0d, expected %0d ch %0d", hold_chk_bad,
                         hold_chk_channel, pk[id].bad, pk[id].channel));
        if (pk[id].bad && (hold_chk_end !== field(pk[id].channel, pk[id].s + pk[id].c)))
          fail($sformatf("hold lane cancel end %0d, expected %0d", hold_chk_end,
                         field(pk[id].channel, pk[id].s + pk[id].c)));
      end
    end
    if (hold_beat_valid === 1'b1 && hold_beat_ready) begin
      if (hold_beat_first && lane_beats.size() != 0) fail("hold lane first beat inside a packet");
      lane_beats.push_back(hold_beat_data);
      if (hold_beat_last) begin
        int id;
        checks++;
        if (lane_dec_q.size() == 0) begin
          fail("hold lane packet ended before its decision");
        end else begin
          id = lane_dec_q.pop_front().id;
          if (lane_beats.size() != pk[id].beats || hold_beat_keep !== pk[id].last_keep)
            fail($sformatf("ch %0d: released %0d beats keep %h, written %0d keep %h", pk[id].channel,
                           lane_beats.size(), hold_beat_keep, pk[id].beats, pk[id].last_keep));
          else
            foreach (lane_beats[b])
              if (lane_beats[b] !== pk[id].data[b]) begin
                fail($sformatf("ch %0d: released beat %0d differs from the written one", pk[id].channel, b));
                break;
              end
          released_packets++;
          lane_admit_q.push_back(id);
          lane_done(id);
        end
        lane_beats.delete();
      end
    end
  endfunction

  // A hold lane packet leaves the lanes at its last beat, or at its check when that is later.
  function automatic void lane_done(int id);
    pk[id].lane_end = 1;
    pk[id].live = 0;
    try_leave(id);
  endfunction

  // GAP MODEL
  function automatic void observe_ranges();
    if (rng_valid === 1'b1) begin
      int i;
      longint first;
      longint last_end;
      i = {rng_channel, rng_slot};
      first = unfield(rng_channel, rng_first, expect_seq[rng_channel]);
      last_end = unfield(rng_channel, rng_end, expect_seq[rng_channel]);
      if (trace) $display("%0d: range event %0d ch %0d slot %0d [%0d,%0d)", cycle, rng_kind, rng_channel, rng_slot, first, last_end);
      case (rng_kind)
        HFH_RNG_OPEN: begin
          if (slot_used[i]) fail($sformatf("open of used slot %0d", i));
          slot_used[i] = 1;
          slot_real[i] = 0;
          slot_rel_sent[i] = 0;
          slot_first[i] = first;
          slot_end[i] = last_end;
        end
        HFH_RNG_REAL: begin
          if (!slot_used[i]) fail($sformatf("real of free slot %0d", i));
          if (!slot_real[i]) slot_real_at[i] = cycle;
          slot_real[i] = 1;
          slot_first[i] = first;
          slot_end[i] = last_end;
        end
        HFH_RNG_UPDATE: begin
          if (!slot_used[i]) fail($sformatf("update of free slot %0d", i));
          slot_first[i] = first;
          slot_end[i] = last_end;
        end
        default: begin
          slot_used[i] = 0;
          slot_real[i] = 0;
        end
      endcase
    end
    if (rng_force_valid === 1'b1) begin
      forces++;
      forces_seen[rng_force_channel]++;
      if (force_release) begin
        force_q.push_back(int'(rng_force_channel));
        force_at.push_back(cycle);
        if (span_check) force_order(rng_force_channel);
      end
    end
    if (trace && rng_force_valid === 1'b1) $display("%0d: force ch %0d", cycle, rng_force_channel);
    if (trace && hold_cand_valid === 1'b1 && hold_cand_ready)
      $display("%0d: candidate release %0d ch %0d handle %0d seq %0d count %0d recovered %0d", cycle,
               hold_cand_release, hold_cand_channel, hold_cand_handle, hold_cand_seq, hold_cand_count,
               hold_cand_recovered);
    overflow_events += hold_event[HFH_FX_EV_HOLD_OVERFLOW*3+:3];
    for (int e = 0; e < HFH_FX_EV_N; e++)
      if (e != HFH_FX_EV_RANGES_RELEASED) drop_events += int'(hold_event[e*3+:3]);
    released_events += hold_event[HFH_FX_EV_RANGES_RELEASED*3+:3];
    if (hold_drop_event === 1'b1) drop_events++;
  endfunction

  // A range event of the watched channel must carry a range of the reference. A slot stays
  // with its segment, so its end never moves while no packet touches a segment.
  function automatic void check_range_event(int i);
    longint firsts[$];
    longint ends[$];
    longint first;
    longint last_end;
    int ch;
    bit found;
    ch = i / 4;
    first = unfield(ch, rng_first, expect_seq[ch]);
    last_end = unfield(ch, rng_end, expect_seq[ch]);
    checks++;
    if (rng_kind == HFH_RNG_CLOSE) begin
      if (!slot_used[i]) fail($sformatf("ch %0d: close of free slot %0d", ch, i % 4));
      return;
    end
    ranges_of(ch, firsts, ends);
    found = rng_kind != HFH_RNG_OPEN && slot_used[i] && slot_first[i] == first && slot_end[i] == last_end;
    foreach (firsts[r]) if (firsts[r] == first && ends[r] == last_end) found = 1;
    if (!found)
      fail($sformatf("ch %0d slot %0d: range event %0d [%0d,%0d) is not a range of the reference", ch,
                     i % 4, rng_kind, first, last_end));
    if (rng_kind == HFH_RNG_OPEN) begin
      for (int k = 0; k < 4; k++)
        if (ch * 4 + k != i && slot_used[ch*4+k] && slot_end[ch*4+k] == last_end)
          fail($sformatf("ch %0d: range to %0d opened in slot %0d, already in slot %0d", ch, last_end,
                         i % 4, k));
    end else if (slot_used[i] && slot_end[i] != last_end) begin
      fail($sformatf("ch %0d slot %0d: range end moved from %0d to %0d", ch, i % 4, slot_end[i], last_end));
    end
  endfunction

  // The oldest range of a channel that was real by the given cycle, released or not, or -1.
  function automatic int oldest_real(int ch, longint by);
    int best;
    best = -1;
    for (int k = 0; k < 4; k++)
      if (slot_used[ch*4+k] && slot_real[ch*4+k] && slot_real_at[ch*4+k] <= by &&
          (best < 0 || slot_real_at[ch*4+k] < slot_real_at[best]))
        best = ch * 4 + k;
    return best;
  endfunction

  // A force follows the range events of the placement that caused it, so the gap unit, which
  // applies a force after the events up to its own cycle, sees every range of the channel.
  function automatic void force_order(int ch);
    longint firsts[$];
    longint ends[$];
    checks++;
    ranges_of(ch, firsts, ends);
    foreach (firsts[r]) begin
      bit found;
      found = 0;
      for (int k = 0; k < 4; k++)
        if (slot_real[ch*4+k] && slot_first[ch*4+k] == firsts[r] && slot_end[ch*4+k] == ends[r]) found = 1;
      if (!found)
        fail($sformatf("ch %0d: force before the range [%0d,%0d) was reported real", ch, firsts[r], ends[r]));
    end
  endfunction

  task automatic gap_model();
    gap_rel_valid = 0;
    if (gap_rel_req >= 0) begin
      gap_rel_valid = 1;
      gap_rel_channel = 6'(gap_rel_req / 4);
      gap_rel_slot = 2'(gap_rel_req % 4);
      slot_rel_sent[gap_rel_req] = 1;
      return;
    end

    // A force releases the channel's oldest real range unless that one was released already.
    if (force_q.size() > 0 && force_at[0] + 5 <= cycle) begin
      int i;
      i = oldest_real(force_q[0], force_at[0]);
      void'(force_q.pop_front());
      void'(force_at.pop_front());
      if (i >= 0 && !slot_rel_sent[i]) begin
        slot_rel_sent[i] = 1;
        if (trace) $display("%0d: forced release ch %0d slot %0d [%0d,%0d)", cycle, i / 4, i % 4, slot_first[i], slot_end[i]);
        gap_rel_valid = 1;
        gap_rel_channel = 6'(i / 4);
        gap_rel_slot = 2'(i % 4);
        return;
      end
    end
    if (auto_release == 0) return;
    for (int i = 0; i < CH * 4; i++) begin
      if (slot_real[i] && !slot_rel_sent[i] && cycle >= slot_real_at[i] + auto_release) begin
        slot_rel_sent[i] = 1;
        if (trace) $display("%0d: gap release ch %0d slot %0d [%0d,%0d)", cycle, i / 4, i % 4, slot_first[i], slot_end[i]);
        gap_rel_valid = 1;
        gap_rel_channel = 6'(i / 4);
        gap_rel_slot = 2'(i % 4);
        break;
      end
    end
  endtask

  // ONE CYCLE
  bit running;
  int exp_channel_q;
  int chan_clear_next;
  bit trace;
  bit in_clear;

  task automatic cycle_work();
    for (int c = 0; c < CH; c++) begin
      arb_wake[c] = wake_next[c];
      wake_next[c] = 0;
    end
    arb_exp_value = field(exp_channel_q, expect_seq[exp_channel_q]);
    arb_chan_clear_valid = 0;
    if (chan_clear_next >= 0) begin
      arb_chan_clear_valid = 1;
      arb_chan_clear_channel = 6'(chan_clear_next);
      for (int l = 0; l < L; l++) mark_valid[l][chan_clear_next] = 0;
      epoch[chan_clear_next] = 0;
      write_pending[chan_clear_next] = 0;
      chan_clear_next = -1;
    end
    if (rst_n && !clear) begin
      drive_lines();
      arbiter_candidates();
      hold_lane();
      gap_model();
    end else begin
      src_beat_valid = '0;
      arb_dec_valid = '0;
      arb_res_valid = '0;
      msg_admit_valid = '0;
      arb_grant_valid = 0;
      gap_rel_valid = 0;
      hold_cand_ready = 0;
      if (hold_cand_valid === 1'b1 || hold_beat_valid === 1'b1 || rng_valid === 1'b1 ||
          hold_dec_valid === 1'b1)
        if (in_clear) fail("hold output valid during the datapath clear");
    end
    #0.2;
    if (rst_n && !clear) begin
      // A range event of this edge is checked before a candidate of the same edge moves E.
      if (rng_valid === 1'b1 && int'(rng_channel) == rng_watch) check_range_event({rng_channel, rng_slot});
      if (hold_cand_valid === 1'b1 && hold_cand_ready) take_candidate();
      observe_lane();
      observe_ranges();
      observe_lost();
      if (gap_rel_valid && gap_rel_ready === 1'b1) gap_rel_req = -1;
      for (int c = 0; c < CH; c++)
        if (busy_due[c] == cycle) begin
          checks++;
          if (hold_chan_busy[c] !== 1'b1 && busy_ref(c))
            fail($sformatf("ch %0d: hold_chan_busy low after a HOLD decision", c));
        end
    end
    exp_channel_q = hold_exp_channel;
    cycle++;
  endtask

  always @(negedge clk) begin
    if (running) cycle_work();
  end

  task automatic tick();
    @(posedge clk);
    if (cycle > max_cycles) begin
      fail("watchdog");
      finish_test();
    end
  endtask

  task automatic idle(int n);
    repeat (n) tick();
  endtask

  // STIMULUS
  // Queues a copy of [s, s + c) on a line and returns its packet id.
  function automatic int copy(int line, int ch, longint s, int c, bit bad = 0, int divert_at = -1,
                             int beats = 0, int session = -1);
    pkt_t p;
    p.id = pk.size();
    p.line = line;
    p.channel = ch;
    p.s = s;
    p.c = c;
    p.bad = bad;
    p.beats = (beats > 0) ? beats : 3 + urand(10);
    p.stamp = {32'h5000_0000 | 32'(p.id), rnd()};
    for (int b = 0; b < p.beats; b++) p.data.push_back({rnd(), rnd()});
    p.last_keep = 8'hFF >> urand(8);
    p.divert = divert_at;
    p.admit_delay = 3;
    p.skip = 0;
    p.epoch = 0;
    p.follow = 0;
    p.decided_at = -1;
    p.action = DISCARD;
    p.handle = -1;
    p.first = s;
    p.checked = 0;
    p.check_bad = 0;
    p.live = 0;
    p.was_direct = 0;
    p.in_lane = 0;
    p.lane_end = 0;
    p.expect_drop = 0;
    p.session = (session < 0) ? sess_cur[ch] : session;
    p.new_session = 0;
    p.freed_shadow = 0;
    p.kept = 0;
    p.dup_copy = 0;
    p.may_drop = 0;
    p.promoted = 0;
    p.former_shadow = 0;
    p.shadowed = 0;
    p.lose_expected = 0;
    p.lost = 0;
    p.lost_reports = 0;
    p.ended_at = -1;
    p.freed_at = -1;
    pk.push_back(p);
    line_q[line].push_back(p.id);
    return p.id;
  endfunction

  function automatic void start_channel(int ch, longint e);
    expect_seq[ch] = e;
    sink_next[ch] = e;
  endfunction

  // Waits until the lines, the lanes and the candidate port are quiet.
  task automatic quiet(int limit = 20000);
    int n;
    int still;
    n = 0;
    still = 0;
    while (n < limit && still < 60) begin
      bit busy;
      busy = rel_q.size() > 0 || lane_dec_q.size() > 0 || cand_taken;
      for (int l = 0; l < L; l++)
        if (line_q[l].size() > 0 || line_cur[l] >= 0 || res_q[l].size() > 0 || admit_q[l].size() > 0) busy = 1;
      if (busy || hold_cand_valid || hold_beat_valid || rng_valid) still = 0;
      else still++;
      tick();
      n++;
    end
    if (n >= limit) fail("traffic did not settle");
  endtask

  // Every handle and page must be free: all ranges gone, HOLD_FREE full, and a sweep of
  // direct packets on the four lines must be handed every handle but the one the fix
  // source keeps ready.
  task automatic check_returned();
    bit seen[1024];
    int distinct;
    quiet();
    checks++;
    for (int c = 0; c < CH; c++) check_ranges(c);
    check_busy();
    for (int i = 0; i < CH * 4; i++)
      if (slot_used[i]) fail($sformatf("ch %0d slot %0d still open at the end", i / 4, i % 4));
    for (int i = 0; i < pk.size(); i++)
      if (pk[i].live && !pk[i].may_drop && !fifth_seen[pk[i].channel] && pk[i].s + pk[i].c > expect_seq[pk[i].channel])
        fail($sformatf("packet %0d [%0d,%0d) of ch %0d kept and not delivered (E %0d)", i, pk[i].s,
                       pk[i].s + pk[i].c, pk[i].channel, expect_seq[pk[i].channel]));
    if (hold_free_words !== 14'd8192) begin
      fail($sformatf("HOLD_FREE %0d after the test, expected 8192", hold_free_words));
      idle(3000);
      $display("HOLD_FREE %0d after 3,000 more idle cycles", hold_free_words);
    end
    for (int i = 0; i < 1024; i++) seen[i] = 0;
    distinct = 0;
    for (int k = 0; k < 700; k++) begin
      for (int l = 0; l < L; l++) begin
        start_channel(60 + l, expect_seq[60+l]);
        void'(copy(l, 60 + l, expect_seq[60+l] + k * 0, 1));
      end
      quiet_lines();
      for (int i = pk.size() - 4; i < pk.size(); i++)
        if (pk[i].action == DIRECT && !seen[pk[i].handle]) begin
          seen[pk[i].handle] = 1;
          distinct++;
        end
      if (distinct == 1023) break;
    end

    // The fix source never takes here, so its ready handle is the last one.
    if (hold_hdl_valid[4] === 1'b1 && !seen[hold_hdl_handle[4*10+:10]]) distinct++;
    if (distinct != 1024) fail($sformatf("handle sweep found %0d of 1024 handles", distinct));
    quiet();
    if (hold_free_words !== 14'd8192) fail($sformatf("HOLD_FREE %0d after the sweep, expected 8192", hold_free_words));
  endtask

  task automatic quiet_lines();
    int n;
    n = 0;
    while (n < 2000) begin
      bit busy;
      busy = 0;
      for (int l = 0; l < L; l++)
        if (line_q[l].size() > 0 || line_cur[l] >= 0 || res_q[l].size() > 0 || admit_q[l].size() > 0) busy = 1;
      if (!busy) break;
      tick();
      n++;
    end
    idle(2);
  endtask

  function automatic void expect_delivered(int ch, longint last_end, int gaps = -1);
    checks++;
    if (sink_next[ch] != last_end)
      fail($sformatf("ch %0d: delivered up to %0d, expected %0d", ch, sink_next[ch], last_end));
  endfunction

  // Datapath clear of n cycles. Everything the reference keeps is dropped with it. The
  // clear changes after the edge, like the inputs driven at negedge, so the unit and its
  // checkers see it from the same edge.
  task automatic datapath_clear(int n, bit hardware = 0);
    if (hardware) rst_n <= 0;
    else clear <= 1;
    tick();
    for (int i = 0; i < pk.size(); i++) begin
      pk[i].live = 0;
      pk[i].in_lane = 0;
    end
    for (int c = 0; c < CH; c++) begin
      pw[c] = 0;
      in_lanes[c] = 0;
      gap_next[c] = 0;
      wake_next[c] = 0;
      sess_wait[c] = -1;
      draining[c] = 0;
      busy_due[c] = -1;
      write_pending[c] = 0;
      epoch[c] = 0;
      first_next[c] = 0;
      pw_first[c] = 0;
      promo[c] = 0;
      nostate[c] = 0;
      beat[c] = 0;
      for (int l = 0; l < L; l++) begin
        mark_valid[l][c] = 0;
        lead_id[l][c] = -1;
      end
    end
    lost_wait.delete();
    for (int i = 0; i < CH * 4; i++) begin
      slot_used[i] = 0;
      slot_real[i] = 0;
    end
    for (int l = 0; l < L; l++) begin
      line_q[l].delete();
      res_q[l].delete();
      admit_q[l].delete();
      line_cur[l] = -1;
      line_wait[l] = 0;
    end
    for (int g = 0; g < S; g++) begin
      unreported[g].delete();
      newest_kept[g] = -1;
    end
    force_q.delete();
    force_at.delete();
    rel_q.delete();
    lane_dec_q.delete();
    lane_beats.delete();
    lane_admit_q.delete();
    lane_pending_check.delete();
    cand_taken = 0;
    in_clear = 1;
    idle(n - 1 + ((cycle + n - 1) % 2));
    in_clear = 0;
    if (hardware) rst_n <= 1;
    else clear <= 0;
  endtask

  task automatic finish_test();
    int fd;
    string verdict;
    if (checks == 0) fail("nothing was checked");
    verdict = (errors == 0) ? "PASS" : $sformatf("FAIL %0d errors", errors);
    $display("%s: %s (%0d checks, %0d packets, %0d released on the hold lane, %0d forces, %0d cycles)",
             test_name, verdict, checks, pk.size(), released_packets, forces, cycle);
    if (res_path != "") begin
      fd = $fopen(res_path, "w");
      $fdisplay(fd, "%s", verdict);
      $fdisplay(fd, "%0d checks, %0d packets, %0d released on the hold lane, %0d cycles", checks,
                pk.size(), released_packets, cycle);
      $fclose(fd);
    end
    $finish;
  endtask

  `include "hold_tests.svh"

  // MAIN
  initial begin
    int unsigned seed;
    errors = 0;
    checks = 0;
    cycle = 0;
    released_packets = 0;
    promo_grants = 0;
    max_cycles = 2000000;
    if (!$value$plusargs("test=%s", test_name)) test_name = "hold_gap_release";
    if (!$value$plusargs("res=%s", res_path)) res_path = "";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    trace = $test$plusargs("trace");
    rng_state = 32'h9E37_79B9 ^ (seed * 32'h85EB_CA6B);
    if (rng_state == 0) rng_state = 1;
    for (int c = 0; c < CH; c++) begin
      expect_seq[c] = 0;
      sink_next[c] = 0;
      pw[c] = 0;
      in_lanes[c] = 0;
      gap_next[c] = 0;
      wake_next[c] = 0;
      delivered[c] = 0;
      rollback_at[c] = -100;
      sess_cur[c] = 0;
      sess_prev[c] = -1;
      sess_wait[c] = -1;
      draining[c] = 0;
      busy_due[c] = -1;
      epoch[c] = 0;
      write_pending[c] = 0;
      first_next[c] = 0;
      pw_first[c] = 0;
      promo[c] = 0;
      promo_granted_id[c] = -1;
      nostate[c] = 0;
      beat[c] = 0;
      for (int l = 0; l < L; l++) begin
        mark_valid[l][c] = 0;
        lead_id[l][c] = -1;
      end
      seq_w[c] = 8;
      seq_base[c] = 0;
      gap_set_at[c] = 0;
      force_due[c] = 0;
      fifth_seen[c] = 0;
      forces_seen[c] = 0;
    end
    for (int g = 0; g < S; g++) begin
      newest_kept[g] = -1;
      last_admit_at[g] = -100;
    end
    hold_drops = 0;
    store_exhausted = 0;
    lost_reports = 0;
    same_lane = 1;
    span_check = 0;
    segment_limit = 0;
    force_release = 0;
    loss_check = 0;
    skipped_messages = 0;
    line_gap = 14;
    session_starts = 0;
    write_delay = 0;
    for (int i = 0; i < CH * 4; i++) begin
      slot_used[i] = 0;
      slot_real[i] = 0;
    end
    for (int l = 0; l < L; l++) begin
      line_cur[l] = -1;
      line_wait[l] = 0;
    end
    auto_release = 300;
    gap_rel_req = -1;
    rng_watch = -1;
    cand_ready_pct = 100;
    cand_wait_id = -1;
    wake_ch = -1;
    wake_k = 0;
    wake_start_only = 0;
    wake_good_only = 0;
    wake_beat_at = -1;
    wake_armed_at = 0;
    wake_syncs = 0;
    offer_ch = -1;
    offer_dec_id = -1;
    offer_waiting = 0;
    offer_delta = 0;
    offer_at = -1;
    offer_armed_at = 0;
    offer_syncs = 0;
    winner_always = 0;
    drop_events = 0;
    beat_ready_pct = 100;
    cand_taken = 0;
    exp_channel_q = 0;
    chan_clear_next = -1;
    in_clear = 0;
    rst_n = 0;
    clear = 0;
    src_beat_valid = '0;
    src_beat_data = '0;
    src_beat_keep = '0;
    src_beat_first = '0;
    src_beat_last = '0;
    arb_dec_valid = '0;
    arb_dec_action = '0;
    arb_dec_handle = '0;
    arb_dec_channel = '0;
    arb_dec_seq = '0;
    arb_dec_skip = '0;
    arb_dec_count = '0;
    arb_dec_plen = '0;
    arb_dec_poff = '0;
    arb_dec_moff = '0;
    arb_dec_lenfmt = '0;
    arb_dec_seqw = '0;
    arb_dec_time = '0;
    arb_dec_flags = '0;
    arb_dec_winner = '0;
    arb_dec_first = '0;
    fix_dec_valid = 0;
    arb_res_valid = '0;
    arb_res_bad = '0;
    arb_res_handle = '0;
    hold_cand_ready = 0;
    arb_grant_valid = 0;
    arb_grant_action = 0;
    arb_grant_handle = 0;
    arb_grant_seq = 0;
    arb_grant_skip = 0;
    arb_grant_flags = 0;
    arb_grant_winner = 0;
    arb_exp_value = 0;
    arb_wake = '0;
    arb_chan_clear_valid = 0;
    arb_chan_clear_channel = 0;
    msg_admit_valid = '0;
    msg_admit_divert = '0;
    msg_admit_index = '0;
    msg_admit_channel = '0;
    hold_beat_ready = 1;
    gap_rel_valid = 0;
    gap_rel_channel = 0;
    gap_rel_slot = 0;
    running = 1;
    idle(3);
    rst_n = 1;
    idle(4);
    run_test(test_name);
    check_returned();
    finish_test();
  end

endmodule
