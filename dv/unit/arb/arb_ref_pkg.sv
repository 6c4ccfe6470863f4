package arb_ref_pkg;

  localparam int LINES = 4;
  localparam int SOURCES = 5;  // lines, then rebuilt packets
  localparam int FIX = 4;
  localparam int LANES = 6;  // sources, then the hold lane
  localparam int HOLD_LANE = 5;
  localparam int CHANNELS = 64;
  localparam int LANE_LIMIT = 255;
  localparam int HANDLE_REFILL = 2;

  localparam bit [2:0] KIND_DATA = 3'd0;
  localparam bit [2:0] KIND_HEARTBEAT = 3'd1;
  localparam bit [2:0] KIND_EOS = 3'd2;
  localparam bit [2:0] KIND_PARITY = 3'd3;
  localparam bit [2:0] KIND_DROP = 3'd4;

  localparam bit [1:0] ACT_DISCARD = 2'd0;
  localparam bit [1:0] ACT_DIRECT = 2'd1;
  localparam bit [1:0] ACT_HOLD = 2'd2;
  localparam bit [1:0] ACT_SHADOW = 2'd3;

  // Counter events raised by the arbiter
  localparam int EV_DIRECT = 0;
  localparam int EV_DUPLICATE = 1;
  localparam int EV_OLD_SESSION = 2;
  localparam int EV_SESSION = 3;
  localparam int EV_HOLD_DROP = 6;
  localparam int EV_HEARTBEAT = 9;
  localparam int EV_EOS = 10;
  localparam int EV_CHAN_RESET_DROP = 11;
  localparam int EV_N = 13;

  // Roles of a line record
  localparam int ROLE_WINNER = 0;  // direct packet, pending winner
  localparam int ROLE_BEAT = 1;  // heartbeat move of E, no handle
  localparam int ROLE_HELD = 2;  // held packet with its check open
  localparam int ROLE_SHADOW = 3;  // shadow with its check open
  localparam int ROLE_HOLD_WINNER = 4;  // held packet released on the hold lane, check open

  typedef struct {
    bit valid;
    bit [2:0] kind;
    bit [5:0] channel;
    bit [79:0] session;
    longint unsigned seq;
    int unsigned count;
    int unsigned plen;
    int unsigned poff;
    longint unsigned time_stamp;
    bit [3:0] tag;
  } hdr_t;

  typedef struct {
    bit valid;
    bit bad;
    bit [3:0] tag;
  } fc_t;

  typedef struct {
    bit valid;
    bit is_release;
    bit [5:0] channel;
    bit [9:0] handle;
    longint unsigned seq;
    int unsigned count;
    int unsigned index;
    bit good;
    bit start;
    bit recovered;
  } cand_t;

  typedef struct {
    bit valid;
    bit divert;
    bit follow;
    int unsigned index;
    bit [5:0] channel;
  } admit_t;

  typedef struct {
    longint unsigned due;
    bit [1:0] action;
    bit [5:0] channel;
    longint unsigned seq;
    int unsigned skip;
    int unsigned count;
    int unsigned plen;
    int unsigned poff;
    int unsigned moff;
    int unsigned lenfmt;
    int unsigned seqw;
    longint unsigned time_stamp;
    bit [2:0] flags;
    bit [9:0] handle;
    bit [9:0] winner;
    bit epoch;
  } dec_t;

  typedef struct {
    longint unsigned due;
    bit bad;
    bit [5:0] channel;
    longint unsigned first;
    longint unsigned last_end;
    longint unsigned time_stamp;
  } chk_t;

  typedef struct {
    longint unsigned due;
    bit bad;
    bit [9:0] handle;
  } res_t;

  typedef struct {
    longint unsigned due;
    bit is_release;
    bit [1:0] action;
    bit [9:0] handle;
    longint unsigned seq;
    int unsigned skip;
    bit [2:0] flags;
    bit [9:0] winner;
  } grant_t;

  typedef struct {
    longint unsigned due;
    int counts[EV_N];
    int unmatched;  // REPLIES_UNMATCHED on arb_fx_event
  } event_t;

  typedef struct {
    longint unsigned due;
    bit [5:0] channel;
  } clear_t;

  typedef struct {
    longint unsigned due;
    bit [5:0] channel;
  } wake_t;

  // A direct packet in a lane, until its admission report
  typedef struct {
    bit [5:0] channel;
    longint unsigned first;  // s of message 0
    int unsigned count;
    bit recovered;
    bit [9:0] handle;
    bit failed;  // its bad check has been applied
    int lane;
    bit follow;  // reported as following a diversion of its channel
    bit follow_ok;  // decided before the E write of an earlier diversion on its lane
    int unsigned skip;  // first message the lane was to deliver
    bit gap_flag;  // gap flag of the decision
    bit first_packet;  // the first packet after a reset
    int unsigned index;  // first message not admitted, for a diversion
    longint unsigned from;  // first step that may write the diversion
  } lane_entry_t;

  // A packet kept in hold, as the testbench's hold side sees it
  typedef struct {
    bit [9:0] handle;
    bit [5:0] channel;
    longint unsigned first;  // first undelivered sequence
    int unsigned count;  // messages from first to the end
    int unsigned index;  // index of first in the packet
    int check;  // 0 open, 1 good
    bit recovered;
    bit new_session;
    bit shadow;
    bit [9:0] winner;
    bit promoted;  // a promoted shadow whose check is still open
    bit member;  // a former shadow or held first packet that its channel's promotion waits for
    bit lost;  // hold gave it up and keeps only its handle until its check
    longint unsigned visible;  // first cycle hold_chan_busy shows it
    longint unsigned retry;  // earliest cycle of the next offer
    longint unsigned resolved;  // step that applied its winner's check
    longint unsigned lose_at;  // step of the hold side's lost report, 0 until it decides
  } kept_t;

  typedef struct {
    longint unsigned from;
    bit valid;
    bit [9:0] handle;
  } handle_step_t;

  class arb_ref;
    // Configuration: per channel sequence width in bytes, first-message offset, length format
    int unsigned width[CHANNELS];
    int unsigned moff[CHANNELS];
    int unsigned lenfmt[CHANNELS];

    // Channel state
    bit valid[CHANNELS];
    longint unsigned expect_seq[CHANNELS];
    bit [79:0] cur_session[CHANNELS];
    bit [79:0] prev_session[CHANNELS];
    bit prev_ok[CHANNELS];
    bit gap_pending[CHANNELS];
    int in_lanes[CHANNELS];
    int last_lane[CHANNELS];
    bit [79:0] new_session[CHANNELS];  // spare slot of a waiting switch
    bit new_waiting[CHANNELS];
    bit draining[CHANNELS];  // switch committed, old session still held
    int new_open[CHANNELS];  // new-session packets whose check is open or good
    bit epoch[CHANNELS];  // diversion epoch
    bit promo[CHANNELS];  // promotion after a failed or diverted first packet
    bit promo_tentative[CHANNELS];  // the failure or loss of its last member ends the promotion
    int promo_open[CHANNELS];  // promoted shadows whose check is open
    // Promotion starts and passed promoted shadows of the last steps, and whether the
    // candidate on hold's port was offered before hold saw one of its channel
    longint unsigned stale_at[$];
    int stale_channel[$];
    bit port_valid;  // set by the testbench before each step
    int port_channel;
    bit port_stale;

    bit wake_late[CHANNELS];  // arb_wake of a promoted shadow's bad check

    // Line records
    bit rec_open[LINES];
    int rec_role[LINES];
    bit [5:0] rec_channel[LINES];
    bit [3:0] rec_tag[LINES];
    bit [9:0] rec_handle[LINES];
    bit rec_deliver[LINES];
    bit rec_first[LINES];
    bit rec_new_session[LINES];
    longint unsigned rec_d[LINES];
    longint unsigned rec_end[LINES];
    longint unsigned rec_restore[LINES];
    longint unsigned rec_time[LINES];
    bit rec_saved_gap[LINES];
    bit rec_keep_e[LINES];  // a diversion wrote E over this winner, so its bad check restores nothing
    bit [9:0] rec_closed_handle[LINES];  // a winner record closed by the check of a step
    longint unsigned rec_closed_step[LINES];

    // Hold side: ready handles, kept packets, busy bits
    handle_step_t hdl_steps[SOURCES][$];
    longint unsigned hdl_last_take[SOURCES];
    bit [9:0] hdl_next;
    bit hdl_off[SOURCES];
    bit hdl_starved[SOURCES];  // took its handle while none was free
    int hdl_withheld;  // takes that left a source without a ready handle
    int hdl_pool;  // handles the hold side binds, 1,024 unless a run asks for fewer
    kept_t kept[$];
    bit [63:0] busy_force;
    longint unsigned hold_decided[CHANNELS];  // cycle of the last HOLD decision's step

    // Lanes: direct packets waiting for their admission report, and diversions waiting for
    // their write of E
    lane_entry_t lane_fifo[LANES][$];
    lane_entry_t divert_q[LANES][$];  // diversion reports waiting for a write slot
    bit [63:0] report_next;  // channels with a diversion report in the next cycle
    int cleared_channel;  // channel whose reset completes in this cycle, or -1
    int clear_shown;  // channel of arb_chan_clear_valid in this cycle, whose diversions are dropped
    bit [9:0] winners_good[$];  // winners whose good check was applied in this cycle
    bit [9:0] dup_wait[$];  // shadows of a good winner whose own check is open
    bit [9:0] failing_now[$];  // shadows whose bad check is applied in this cycle
    int promotions;  // promotions started, by a bad check or by a diversion
    int promo_grants;
    int promo_lost;  // promotions that ended with no shadow left
    int lost_shadows;  // lost reports of shadows whose winner was open
    int lost_promoted;  // lost reports applied as a promoted shadow's bad check
    int lost_other;  // lost reports that changed nothing
    int span_holds;  // copies of a heartbeat span held behind E
    int first_holds;  // first packets held because they could not go direct
    bit touched[CHANNELS];  // a header, candidate or winner check of the channel in stage 1
    longint unsigned e_early[CHANNELS];  // E as the read port shows it in the next cycle
    bit valid_early[CHANNELS];
    bit [79:0] session_early[CHANNELS];  // the same for the session read port

    bit trace;

    // Candidates taken while a diversion of their channel is in flight
    int flight_releases;
    int flight_offers;
    int lane_releases;  // releases answered HOLD for a packet in lanes 0 to 3 alone

    // Recovery-line filter
    bit [63:0] rec_open_req;
    bit unsolicited;
    int cycle_unmatched;
    int total_unmatched;

    // Channel reset
    bit reset_active;
    int reset_channel;
    bit record_prev1[CHANNELS];  // a record named the channel after the previous cycle
    bit record_prev2[CHANNELS];

    // Slot 0 arbitration between the fix header and the hold candidate
    bit cand_turn;

    // Expected outputs
    dec_t dec_q[SOURCES][$];
    chk_t chk_q[SOURCES][$];
    res_t res_q[SOURCES][$];
    grant_t grant_q[$];
    event_t event_q[$];
    clear_t clear_q[$];
    wake_t wake_q[$];
    int cycle_events[EV_N];
    int total_events[EV_N];
    int total_actions[4];
    int total_grants[4];
    longint unsigned wake_before[CHANNELS];
    bit wake_write[CHANNELS];  // E written by a diversion, even with its own value
    longint unsigned now;

    function new();
      for (int c = 0; c < CHANNELS; c++) begin
        width[c] = 8;
        moff[c] = 20;
        lenfmt[c] = 2;
      end
      rec_open_req = '1;
      unsolicited = 0;
      total_unmatched = 0;
      flight_releases = 0;
      flight_offers = 0;
      lane_releases = 0;
      promotions = 0;
      promo_grants = 0;
      promo_lost = 0;
      lost_shadows = 0;
      lost_promoted = 0;
      lost_other = 0;
      span_holds = 0;
      first_holds = 0;
      trace = 0;
      hdl_next = 10'd1;
      hdl_withheld = 0;
      hdl_pool = 1024;
      busy_force = '0;
      for (int g = 0; g < SOURCES; g++) hdl_off[g] = 0;
      for (int a = 0; a < 4; a++) begin
        total_actions[a] = 0;
        total_grants[a] = 0;
      end
      reset_all(0);
    endfunction

    function void reset_all(longint unsigned t);
      for (int c = 0; c < CHANNELS; c++) begin
        valid[c] = 0;
        expect_seq[c] = 0;
        cur_session[c] = '0;
        prev_session[c] = '0;
        prev_ok[c] = 0;
        gap_pending[c] = 0;
        in_lanes[c] = 0;
        last_lane[c] = 0;
        new_waiting[c] = 0;
        new_session[c] = '0;
        draining[c] = 0;
        new_open[c] = 0;
        epoch[c] = 0;
        promo[c] = 0;
        promo_tentative[c] = 0;
        promo_open[c] = 0;
        wake_late[c] = 0;
        record_prev1[c] = 0;
        record_prev2[c] = 0;
        hold_decided[c] = 0;
      end
      for (int l = 0; l < LINES; l++) begin
        rec_open[l] = 0;
        rec_closed_step[l] = '1;
      end
      stale_at.delete();
      stale_channel.delete();
      port_stale = 0;
      for (int l = 0; l < LANES; l++) lane_fifo[l].delete();
      for (int l = 0; l < LANES; l++) divert_q[l].delete();
      report_next = '0;
      clear_shown = -1;
      dup_wait.delete();
      kept.delete();
      for (int g = 0; g < SOURCES; g++) begin
        handle_step_t h;
        hdl_steps[g].delete();
        h.from = t;
        h.valid = 1;
        h.handle = hdl_next;
        hdl_next++;
        hdl_steps[g].push_back(h);
        hdl_last_take[g] = 0;
        hdl_starved[g] = 0;
      end
      reset_active = 0;
      reset_channel = 0;
      cand_turn = 0;
      for (int c = 0; c < CHANNELS; c++) begin
        wake_before[c] = wake_view(c);
        valid_early[c] = 0;
        touched[c] = 0;
        wake_write[c] = 0;
      end
    endfunction

    // Datapath clear in cycle t: expected outputs due after t are never sent.
    function void datapath_clear(longint unsigned t);
      for (int g = 0; g < SOURCES; g++) begin
        while (dec_q[g].size() > 0 && dec_q[g][$].due > t) void'(dec_q[g].pop_back());
        while (chk_q[g].size() > 0 && chk_q[g][$].due > t) void'(chk_q[g].pop_back());
        while (res_q[g].size() > 0 && res_q[g][$].due > t) void'(res_q[g].pop_back());
      end
      while (grant_q.size() > 0 && grant_q[$].due > t) void'(grant_q.pop_back());
      while (event_q.size() > 0 && event_q[$].due > t) void'(event_q.pop_back());
      while (clear_q.size() > 0 && clear_q[$].due > t) void'(clear_q.pop_back());
      while (wake_q.size() > 0 && wake_q[$].due > t) void'(wake_q.pop_back());
      reset_all(t);
    endfunction

    // SEQUENCE ARITHMETIC
    function longint unsigned mask(int ch);
      if (width[ch] < 1 || width[ch] >= 8) return 64'hFFFF_FFFF_FFFF_FFFF;
      return (64'd1 << (8 * width[ch])) - 1;
    endfunction

    function int top_bit(int ch);
      return (width[ch] < 1 || width[ch] >= 8) ? 63 : 8 * width[ch] - 1;
    endfunction

    // Serial-number a < b at the channel's width
    function bit is_before(int ch, longint unsigned a, longint unsigned b);
      longint unsigned diff;
      diff = (a - b) & mask(ch);
      return diff[top_bit(ch)];
    endfunction

    // HANDLES
    // The ready handle a source shows in cycle x.
    function handle_step_t hdl_shown(int g, longint unsigned x);
      handle_step_t h;
      h.from = 0;
      h.valid = 0;
      h.handle = 0;
      foreach (hdl_steps[g][i]) if (hdl_steps[g][i].from <= x) h = hdl_steps[g][i];
      if (hdl_off[g] && x != hdl_last_take[g]) h.valid = 0;
      return h;
    endfunction

    function void hdl_prune(longint unsigned x);
      for (int g = 0; g < SOURCES; g++)
        while (hdl_steps[g].size() > 1 && hdl_steps[g][1].from <= x) void'(hdl_steps[g].pop_front());
    endfunction

    // A header in stage 0 in cycle t finds a handle in stage 1 that no decision in stage 2
    // has taken.
    function bit hdl_ready(int g, longint unsigned t);
      handle_step_t h;
      h = hdl_shown(g, t + 1);
      return h.valid && hdl_last_take[g] != t + 1;
    endfunction

    // A handle is in use while a kept packet, a record, a lane entry, a diversion waiting for
    // its slot or a ready handle of a source holds it.
    function void hdl_used(ref bit used[1024]);
      for (int n = 0; n < 1024; n++) used[n] = 0;
      foreach (kept[i]) used[kept[i].handle] = 1;
      for (int l = 0; l < LINES; l++) if (rec_open[l]) used[rec_handle[l]] = 1;
      for (int l = 0; l < LANES; l++) begin
        foreach (lane_fifo[l][i]) used[lane_fifo[l][i].handle] = 1;
        foreach (divert_q[l][i]) used[divert_q[l][i].handle] = 1;
      end
      for (int g = 0; g < SOURCES; g++)
        foreach (hdl_steps[g][i]) if (hdl_steps[g][i].valid) used[hdl_steps[g][i].handle] = 1;
    endfunction

    // The next free handle from hdl_next on, or -1 when every handle below hdl_pool is in use.
    function int hdl_free();
      bit used[1024];
      hdl_used(used);
      for (int n = 0; n < 1024; n++) begin
        bit [9:0] h;
        h = hdl_next + 10'(n);
        if (!used[h] && int'(h) < hdl_pool) return int'(h);
      end
      return -1;
    endfunction

    // Hold withholds the ready handle of a source while no handle is free, so the arbiter
    // keeps nothing of it, and never binds a handle that is still in use.
    function bit [9:0] hdl_take(int g, longint unsigned due);
      handle_step_t h, off, on;
      int free;
      h = hdl_shown(g, due);
      off.from = due + 1;
      off.valid = 0;
      off.handle = h.handle;
      hdl_steps[g].push_back(off);
      hdl_last_take[g] = due;
      free = hdl_free();
      if (free < 0) begin
        hdl_starved[g] = 1;
        hdl_withheld++;
        if (trace) $display("%0d: model source %0d has no free handle", now, g);
        return h.handle;
      end
      on.from = due + HANDLE_REFILL;
      on.valid = 1;
      on.handle = 10'(free);
      hdl_next = 10'(free) + 10'd1;
      hdl_steps[g].push_back(on);
      return h.handle;
    endfunction

    // One starved source is refilled per cycle, lowest first, once a handle is free.
    function void hdl_refill(longint unsigned t);
      handle_step_t on;
      int free;
      for (int g = 0; g < SOURCES; g++) begin
        if (!hdl_starved[g]) continue;
        free = hdl_free();
        if (free < 0) return;
        on.from = t + 2;
        if (on.from < hdl_last_take[g] + HANDLE_REFILL) on.from = hdl_last_take[g] + HANDLE_REFILL;
        on.valid = 1;
        on.handle = 10'(free);
        hdl_next = 10'(free) + 10'd1;
        hdl_steps[g].push_back(on);
        hdl_starved[g] = 0;
        return;
      end
    endfunction

    // CHANNEL QUERIES
    function int winner_line(int ch);
      for (int l = 0; l < LINES; l++)
        if (rec_open[l] && rec_channel[l] == ch &&
            (rec_role[l] == ROLE_WINNER || rec_role[l] == ROLE_BEAT || rec_role[l] == ROLE_HOLD_WINNER))
          return l;
      return -1;
    endfunction

    function bit pending(int ch);
      return winner_line(ch) >= 0;
    endfunction

    function bit has_record(int ch);
      for (int l = 0; l < LINES; l++) if (rec_open[l] && rec_channel[l] == ch) return 1;
      return 0;
    endfunction

    function bit busy(int ch, longint unsigned x);
      if (busy_force[ch]) return 1;
      // packets of a session that waits are not of the current session yet
      foreach (kept[i])
        if (kept[i].channel == ch && kept[i].visible <= x && !(kept[i].new_session && new_waiting[ch]) &&
            !kept[i].lost)
          return 1;
      return 0;
    endfunction

    // hold_chan_busy as the hold side drives it in cycle x
    function bit [63:0] busy_vector(longint unsigned x);
      bit [63:0] v;
      v = busy_force;
      foreach (kept[i])
        if (kept[i].visible <= x && !(kept[i].new_session && new_waiting[kept[i].channel]) &&
            !kept[i].lost)
          v[kept[i].channel] = 1'b1;
      return v;
    endfunction

    // Stage 1 sees a packet of the channel in the lanes while a diversion or follow report of
    // the channel arrives or waits, because the lane may be done with the packet before E' is
    // written.
    function bit [63:0] in_flight();
      bit [63:0] v;
      v = '0;
      for (int l = 0; l < LANES; l++) foreach (divert_q[l][i]) v[divert_q[l][i].channel] = 1'b1;
      return v;
    endfunction

    // A diversion or follow of the channel is reported in the stage 1 cycle or waits.
    function bit divert_seen(int ch);
      if (report_next[ch]) return 1;
      for (int l = 0; l < LANES; l++) foreach (divert_q[l][i]) if (divert_q[l][i].channel == ch) return 1;
      return 0;
    endfunction

    function bit in_lanes_seen(int ch);
      return in_lanes[ch] > 0 || divert_seen(ch);
    endfunction

    // A packet of the channel in lanes 0 to 3 can still be diverted and move E back.
    function bit in_line_lanes(int ch);
      return in_lanes[ch] > 0 && last_lane[ch] < LINES;
    endfunction

    function void count_event(int ev);
      cycle_events[ev]++;
      total_events[ev]++;
    endfunction

    // What arb_wake reports a change of
    function longint unsigned wake_view(int ch);
      int w;
      w = winner_line(ch);
      return expect_seq[ch] ^ {in_lanes[ch][7:0], 56'd0} ^
             ((w < 0) ? 64'd0 : {w[1:0], rec_tag[w], 1'b1, 57'd0});
    endfunction

    function void lanes_add(int ch, int lane, longint unsigned first, int unsigned count,
                            bit recovered, bit [9:0] handle, int unsigned skip = 0,
                            bit gap_flag = 0, bit first_packet = 0);
      lane_entry_t e;
      in_lanes[ch]++;
      last_lane[ch] = lane;
      e.channel = ch[5:0];
      e.first = first;
      e.count = count;
      e.recovered = recovered;
      e.handle = handle;
      e.failed = 0;
      e.lane = lane;
      e.follow = 0;
      e.follow_ok = 0;
      e.skip = skip;
      e.gap_flag = gap_flag;
      e.first_packet = first_packet;
      e.index = 0;
      e.from = 0;
      lane_fifo[lane].push_back(e);
    endfunction

    // KEPT PACKETS
    function int kept_find(bit [9:0] handle);
      foreach (kept[i]) if (kept[i].handle == handle) return i;
      return -1;
    endfunction

    function void kept_add(bit [9:0] handle, int ch, longint unsigned first, int unsigned count,
                           int check, bit recovered, bit new_sess, bit shadow, bit [9:0] winner,
                           longint unsigned visible);
      kept_t k;
      k.handle = handle;
      k.channel = ch[5:0];
      k.first = first;
      k.count = count;
      k.index = 0;
      k.check = check;
      k.recovered = recovered;
      k.new_session = new_sess;
      k.shadow = shadow;
      k.winner = winner;
      k.promoted = 0;
      k.member = 0;
      k.lost = 0;
      k.visible = visible;
      k.retry = visible;
      k.resolved = '1;
      k.lose_at = 0;
      kept.push_back(k);
    endfunction

    // A winner's check frees its good shadows or turns them into held packets.
    function void shadows_resolve(bit [9:0] winner, bit bad);
      for (int i = kept.size() - 1; i >= 0; i--) begin
        if (kept[i].shadow && kept[i].winner == winner) begin
          if (bad) begin
            kept[i].shadow = 0;
            kept[i].retry = now + 4;
            kept[i].resolved = now;
          end else begin
            if (kept[i].check == 1) count_event(EV_DUPLICATE);
            else dup_wait.push_back(kept[i].handle);
            kept.delete(i);
          end
        end
      end
    endfunction

    function void kept_check(bit [9:0] handle, bit bad);
      int i, ch;
      bit was_promoted;
      foreach (dup_wait[j]) begin
        if (dup_wait[j] == handle) begin
          if (!bad) count_event(EV_DUPLICATE);
          dup_wait.delete(j);
          break;
        end
      end
      i = kept_find(handle);
      if (i < 0) return;
      ch = kept[i].channel;
      was_promoted = kept[i].promoted;
      if (was_promoted) begin
        if (!bad) stale_mark(ch);
        if (promo[ch]) promo_open[ch]--;
      end
      if (bad || kept[i].lost) kept.delete(i);
      else begin
        kept[i].check = 1;
        kept[i].promoted = 0;
      end
      if (was_promoted && bad && promo[ch]) begin
        wake_late[ch] = 1;
        promotion_check(ch);
      end
    endfunction

    // PROMOTION
    // A bad first packet promotes its shadows when one has passed or one is open and does
    // not fail in this cycle.
    function bit promote_ok(bit [9:0] winner);
      foreach (kept[i]) begin
        if (!kept[i].shadow || kept[i].winner != winner) continue;
        if (kept[i].check == 1) return 1;
        if (!failing(kept[i].handle)) return 1;
      end
      return 0;
    endfunction

    function bit failing(bit [9:0] handle);
      foreach (failing_now[j]) if (failing_now[j] == handle) return 1;
      return 0;
    endfunction

    // The channel keeps its state and any session switch, E stays where the packet left it,
    // and hold's shadows become held packets at or behind E. Every shadow whose check is open
    // or has passed is a member, and the promotion waits while one of them is left.
    function void promote(int ch, bit [9:0] winner);
      promotions++;
      stale_mark(ch);
      if (trace) $display("%0d: model promotion of ch%0d", now, ch);
      promo[ch] = 1;
      promo_tentative[ch] = 1;
      promo_open[ch] = 0;
      gap_pending[ch] = 0;
      foreach (kept[i]) begin
        if (!kept[i].shadow || kept[i].winner != winner) continue;
        kept[i].member = 1;
        if (kept[i].check == 0) begin
          kept[i].promoted = 1;
          promo_open[ch]++;
        end
      end
    endfunction

    // STALE CANDIDATES
    // Hold withholds the channel from the cycle after the event until the shadow is placed.
    // A candidate transferred in the event's step or the next, or waiting on the port two
    // steps after it, was offered before that and is answered HOLD.
    function void stale_mark(int ch);
      stale_at.push_back(now);
      stale_channel.push_back(ch);
    endfunction

    function bit stale_near(int ch, longint unsigned t);
      foreach (stale_at[i]) if (stale_channel[i] == ch && (stale_at[i] == t || stale_at[i] + 1 == t)) return 1;
      return 0;
    endfunction

    function void stale_port(longint unsigned t);
      foreach (stale_at[i])
        if (port_valid && stale_channel[i] == port_channel && stale_at[i] + 2 == t) port_stale = 1;
      while (stale_at.size() > 0 && stale_at[0] + 2 <= t) begin
        void'(stale_at.pop_front());
        void'(stale_channel.pop_front());
      end
    endfunction

    // A promotion with no member left ends, and the channel has no state. A session switch
    // that waits or drains ends with it, and its packets are freed like the others.
    function void promotion_check(int ch);
      if (!promo[ch] || !promo_tentative[ch]) return;
      foreach (kept[i]) if (kept[i].channel == ch && kept[i].member && !kept[i].lost) return;
      promo_lost++;
      if (trace) $display("%0d: model promotion of ch%0d ends with no shadow", now, ch);
      valid[ch] = 0;
      promo[ch] = 0;
      promo_tentative[ch] = 0;
      new_waiting[ch] = 0;
      draining[ch] = 0;
      new_open[ch] = 0;
      foreach (kept[j]) if (kept[j].channel == ch) kept[j].new_session = 0;
    endfunction

    // LOST SHADOWS
    // Hold could not keep a shadow. It no longer counts for its winner, and a member of a
    // promotion no longer holds it up. Hold keeps the handle until the packet's own check, or
    // frees it at once when that check has passed. A report of a handle that hold no longer
    // keeps changes nothing.
    function void shadow_lost(bit [9:0] handle, int channel);
      int i, ch;
      i = kept_find(handle);
      if (i < 0 || kept[i].lost) begin
        lost_other++;
        if (trace) $display("%0d: model lost report of h%0d ch%0d, not kept", now, handle, channel);
        return;
      end
      ch = kept[i].channel;
      if (trace) $display("%0d: model lost report of h%0d ch%0d", now, handle, ch);
      kept[i].lost = 1;
      if (kept[i].shadow) begin
        lost_shadows++;
        kept[i].shadow = 0;
      end else if (kept[i].member && promo[ch]) begin
        lost_promoted++;
        if (kept[i].promoted) promo_open[ch]--;
        kept[i].promoted = 0;
        wake_late[ch] = 1;
      end else lost_other++;
      if (kept[i].check == 1) kept.delete(i);
      promotion_check(ch);
    endfunction

    // FRAME CHECKS
    function void frame_check(longint unsigned t, int line, bit [3:0] tag, bit bad, bit own);
      chk_t r;
      res_t q;
      int ch;
      longint unsigned due;
      if (!rec_open[line] || rec_tag[line] != tag) return;
      ch = rec_channel[line];
      due = own ? t + 3 : t + 2;
      if (rec_role[line] != ROLE_BEAT) begin
        q.due = due;
        q.bad = bad;
        q.handle = rec_handle[line];
        res_q[line].push_back(q);
      end
      if (rec_role[line] == ROLE_WINNER) begin
        r.due = due;
        r.bad = bad;
        r.channel = ch[5:0];
        r.first = rec_d[line];
        r.last_end = rec_end[line];
        r.time_stamp = rec_time[line];
        chk_q[line].push_back(r);
      end
      case (rec_role[line])
        ROLE_WINNER, ROLE_BEAT, ROLE_HOLD_WINNER: begin
          if (bad) begin
            if (rec_role[line] != ROLE_BEAT) begin
              for (int l = 0; l < LANES; l++)
                foreach (lane_fifo[l][i]) if (lane_fifo[l][i].handle == rec_handle[line]) lane_fifo[l][i].failed = 1;
              for (int l = 0; l < LANES; l++)
                foreach (divert_q[l][i]) if (divert_q[l][i].handle == rec_handle[line]) divert_q[l][i].failed = 1;
            end
            if (!rec_keep_e[line]) begin
              gap_pending[ch] = rec_saved_gap[line];
              if (!rec_first[line]) expect_seq[ch] = rec_restore[line];
            end
            if (rec_first[line] && promote_ok(rec_handle[line])) begin
              promote(ch, rec_handle[line]);
            end else if (rec_first[line]) begin
              // no state, so no session switch either
              valid[ch] = 0;
              new_waiting[ch] = 0;
              draining[ch] = 0;
              new_open[ch] = 0;
              promo[ch] = 0;
              promo_tentative[ch] = 0;
              promo_open[ch] = 0;
              foreach (kept[j]) if (kept[j].channel == ch) kept[j].new_session = 0;
            end
          end
          // A good winner's shadows are counted after every check of the cycle, so a shadow
          // failing in the same cycle counts nothing.
          if (rec_role[line] != ROLE_BEAT) begin
            if (bad) shadows_resolve(rec_handle[line], 1);
            else winners_good.push_back(rec_handle[line]);
            kept_check(rec_handle[line], bad);
          end
        end
        ROLE_HELD, ROLE_SHADOW: begin
          kept_check(rec_handle[line], bad);
          if (rec_new_session[line]) session_check(ch, bad);
        end
        default: ;
      endcase
      if (rec_role[line] == ROLE_WINNER || rec_role[line] == ROLE_HOLD_WINNER) begin
        rec_closed_handle[line] = rec_handle[line];
        rec_closed_step[line] = now;
      end
      rec_open[line] = 0;
    endfunction

    // A held new-session packet's check commits the switch or drops the spare slot.
    function void session_check(int ch, bit bad);
      if (!valid[ch]) return;
      if (!bad && new_waiting[ch]) begin
        prev_session[ch] = cur_session[ch];
        prev_ok[ch] = 1;
        cur_session[ch] = new_session[ch];
        new_waiting[ch] = 0;
        new_open[ch] = 0;
        draining[ch] = 1;
      end
      if (new_open[ch] > 0 && bad) new_open[ch]--;
      if (bad && new_waiting[ch] && new_open[ch] == 0) new_waiting[ch] = 0;
    endfunction

    // DECISIONS
    function dec_t dec_init(longint unsigned t, int src, hdr_t h);
      dec_t d;
      int ch;
      ch = h.channel;
      d.due = t + 2;
      d.action = ACT_DISCARD;
      d.channel = h.channel;
      d.seq = h.seq & mask(ch);
      d.skip = 0;
      d.count = h.count;
      d.plen = h.plen;
      d.poff = (src == FIX) ? 0 : h.poff;
      d.moff = moff[ch];
      d.lenfmt = lenfmt[ch];
      d.seqw = (width[ch] < 1 || width[ch] > 8) ? 8 : width[ch];
      d.time_stamp = h.time_stamp;
      d.flags = {src == 3 || src == FIX, 2'b00};
      d.handle = 0;
      d.winner = 0;
      d.epoch = epoch[ch];
      return d;
    endfunction

    // A HOLD decision of the channel is in stage 1 or 2.
    function bit hold_in_flight(int ch, longint unsigned t);
      return hold_decided[ch] == t || hold_decided[ch] + 1 == t;
    endfunction

    function void header(longint unsigned t, int src, hdr_t h, bit quiesce, bit own, bit own_bad);
      dec_t d;
      res_t q;
      chk_t r;
      int ch;
      int lane_owner;
      longint unsigned m, s, e, fin;
      int unsigned c;
      bit is_beat, rec_free, keep_ok, way_clear, overlap, beat_span;
      bit first_hold;
      bit deliver, hold, shadow, is_first, in_order, new_sess;
      ch = h.channel;
      m = mask(ch);
      is_beat = (h.kind == KIND_HEARTBEAT || h.kind == KIND_EOS);
      c = is_beat ? 0 : h.count;
      s = h.seq & m;
      fin = (s + c) & m;
      e = expect_seq[ch];
      d = dec_init(t, src, h);

      rec_free = (src == FIX) || !rec_open[src];
      keep_ok = rec_free && hdl_ready(src, t);
      way_clear = !pending(ch) && !(in_lanes_seen(ch) && last_lane[ch] != src) &&
                  in_lanes[ch] < LANE_LIMIT;
      lane_owner = winner_line(ch);
      overlap = lane_owner >= 0 && is_before(ch, rec_d[lane_owner], fin);
      beat_span = overlap && rec_role[lane_owner] == ROLE_BEAT;

      first_hold = 0;
      deliver = 0;
      hold = 0;
      shadow = 0;
      is_first = 0;
      in_order = 0;
      new_sess = 0;

      if (quiesce || h.kind == KIND_PARITY || h.kind == KIND_DROP) begin
        // discarded without an event
      end else if (reset_active && reset_channel == ch) begin
        count_event(EV_CHAN_RESET_DROP);
      end else if (src == 3 && h.kind == KIND_DATA && !unsolicited && !rec_open_req[ch]) begin
        cycle_unmatched++;
        total_unmatched++;
      end else if (valid[ch] && promo[ch] && is_beat) begin
        count_event(h.kind == KIND_HEARTBEAT ? EV_HEARTBEAT : EV_EOS);
      end else if (valid[ch] && promo[ch] && !draining[ch] && h.session == cur_session[ch]) begin
        // Promotion: data of the session is held until a member is granted. Other sessions
        // are decided below, as if the first packet had gone direct.
        if (keep_ok) hold = 1;
        else count_event(EV_HOLD_DROP);
      end else if (is_beat) begin
        // Beyond E it is always held as [s, s), so the span before it is a range like any other.
        count_event(h.kind == KIND_HEARTBEAT ? EV_HEARTBEAT : EV_EOS);
        if (valid[ch] && h.session == cur_session[ch] && keep_ok && is_before(ch, e, s) &&
            !draining[ch])
          hold = 1;
      end else if (valid[ch] && prev_ok[ch] && h.session == prev_session[ch]) begin
        count_event(EV_OLD_SESSION);
      end else if (!valid[ch]) begin
        // A first packet that cannot go direct is held and starts a promotion.
        if (way_clear && keep_ok) begin
          deliver = 1;
          is_first = 1;
        end else if (keep_ok) begin
          hold = 1;
          first_hold = 1;
        end else count_event(EV_HOLD_DROP);
      end else if (draining[ch] && h.session != cur_session[ch]) begin
        count_event(EV_OLD_SESSION);
      end else if (h.session != cur_session[ch]) begin
        if (new_waiting[ch] && h.session != new_session[ch]) begin
          count_event(EV_OLD_SESSION);
        end else if (keep_ok) begin
          hold = 1;
          new_sess = 1;
        end else count_event(EV_HOLD_DROP);
      end else if (draining[ch]) begin
        if (keep_ok) begin
          hold = 1;
          new_sess = 1;
        end else count_event(EV_HOLD_DROP);
      end else if (!is_before(ch, e, fin)) begin
        // A copy of a heartbeat's span is held behind E, because the heartbeat has no handle.
        if (beat_span && keep_ok) begin
          hold = 1;
          span_holds++;
        end else if (overlap && keep_ok) shadow = 1;
        else if (overlap) count_event(EV_HOLD_DROP);
        else count_event(EV_DUPLICATE);
      end else if (!is_before(ch, e, s)) begin
        if (way_clear && keep_ok) begin
          deliver = 1;
          in_order = 1;
        end else if (keep_ok) hold = 1;
        else count_event(EV_HOLD_DROP);
      end else begin
        if (keep_ok) hold = 1;
        else count_event(EV_HOLD_DROP);
      end

      // decision fields
      if (deliver) begin
        count_event(EV_DIRECT);
        d.action = ACT_DIRECT;
        if (in_order) begin
          d.seq = e;
          d.skip = int'((e - s) & m & 64'hFFFF);
        end
        d.flags[1] = is_first;
        d.flags[0] = in_order && gap_pending[ch];
      end else if (hold) begin
        d.action = ACT_HOLD;
        d.flags[1] = new_sess;
        if (is_beat) d.count = 0;
      end else if (shadow) begin
        d.action = ACT_SHADOW;
        d.winner = rec_handle[lane_owner];
      end
      if (d.action != ACT_DISCARD) d.handle = hdl_take(src, t + 2);
      total_actions[d.action]++;
      dec_q[src].push_back(d);

      // kept packets
      if (hold || shadow) begin
        if (hold) hold_decided[ch] = t;
        kept_add(d.handle, ch, s, c, (src == FIX) ? 1 : 0, d.flags[2], new_sess, shadow, d.winner,
                 t + 3);
        if (first_hold) begin
          // The channel takes the packet's state with the promotion phase, so the packet lies
          // behind E and its grant is the first packet. A failed check while it is the only
          // promoted one returns the channel to no state.
          first_holds++;
          valid[ch] = 1;
          cur_session[ch] = h.session;
          prev_ok[ch] = 0;
          expect_seq[ch] = fin;
          gap_pending[ch] = 0;
          promo[ch] = 1;
          promo_tentative[ch] = src != FIX;
          promo_open[ch] = (src != FIX) ? 1 : 0;
          kept[$].promoted = src != FIX;
          kept[$].member = 1;
          // E is written even when it keeps its value, so hold is woken.
          wake_late[ch] = 1;
        end
        if (new_sess) begin
          // SESSION counts a switch when its session starts to wait.
          if (!draining[ch] && !new_waiting[ch]) count_event(EV_SESSION);
          if (!draining[ch]) begin
            new_session[ch] = h.session;
            new_waiting[ch] = 1;
            new_open[ch]++;
          end
        end
        if (src == FIX) begin
          q.due = t + 3;
          q.bad = 0;
          q.handle = d.handle;
          res_q[FIX].push_back(q);
          if (new_sess) session_check(ch, 0);
        end else begin
          rec_open[src] = 1;
          rec_role[src] = hold ? ROLE_HELD : ROLE_SHADOW;
          rec_channel[src] = ch[5:0];
          rec_tag[src] = h.tag;
          rec_handle[src] = d.handle;
          rec_new_session[src] = new_sess;
          if (own) frame_check(t, src, h.tag, own_bad, 1);
        end
        return;
      end

      if (deliver) begin
        lanes_add(ch, src, s, c, d.flags[2], d.handle, d.skip, d.flags[0], is_first);
        if (src == FIX) begin
          // A rebuilt packet passed its CRC, so it commits at once.
          r.due = t + 3;
          r.bad = 0;
          r.channel = ch[5:0];
          r.first = is_first ? s : e;
          r.last_end = fin;
          r.time_stamp = h.time_stamp;
          chk_q[FIX].push_back(r);
          q.due = t + 3;
          q.bad = 0;
          q.handle = d.handle;
          res_q[FIX].push_back(q);
        end
      end
      if (deliver && src != FIX) begin
        rec_open[src] = 1;
        rec_role[src] = ROLE_WINNER;
        rec_channel[src] = ch[5:0];
        rec_tag[src] = h.tag;
        rec_handle[src] = d.handle;
        rec_deliver[src] = deliver;
        rec_first[src] = is_first;
        rec_new_session[src] = 0;
        rec_d[src] = is_first ? s : e;
        rec_end[src] = fin;
        rec_restore[src] = e;
        rec_time[src] = h.time_stamp;
        rec_saved_gap[src] = gap_pending[ch];
        rec_keep_e[src] = 0;
      end
      if (deliver) begin
        expect_seq[ch] = fin;
        gap_pending[ch] = 0;
        if (is_first) begin
          valid[ch] = 1;
          cur_session[ch] = h.session;
          prev_ok[ch] = 0;
        end
        if (own && src != FIX) frame_check(t, src, h.tag, own_bad, 1);
      end
    endfunction

    // HOLD CANDIDATES
    function void candidate(longint unsigned t, cand_t k);
      grant_t g;
      int ch, line, owner, i;
      longint unsigned m, s, e, fin;
      ch = k.channel;
      m = mask(ch);
      s = k.seq & m;
      fin = (s + k.count) & m;
      e = expect_seq[ch];
      owner = winner_line(ch);
      g.due = t + 2;
      g.is_release = k.is_release;
      g.action = ACT_DISCARD;
      g.handle = k.handle;
      g.seq = 0;
      g.skip = 0;
      g.flags = 0;
      g.winner = 0;
      i = kept_find(k.handle);

      if (!valid[ch] || (reset_active && reset_channel == ch)) begin
        g.action = ACT_DISCARD;
      end else if (promo[ch]) begin
        // The lowest passed packet that hold offers is granted as the first packet.
        // A committed switch starts only after the grant.
        if (k.start && !k.is_release) g.action = draining[ch] ? ACT_HOLD : ACT_DISCARD;
        else if (!k.is_release && k.count > 0 && k.good && !pending(ch) && !in_lanes_seen(ch) &&
                 promo_open[ch] == 0 && !port_stale && !stale_near(ch, t)) begin
          g.action = ACT_DIRECT;
          g.seq = s;
          g.skip = k.index;
          g.flags = {k.recovered, 2'b10};
          expect_seq[ch] = fin;
          gap_pending[ch] = 0;
          promo[ch] = 0;
          promo_tentative[ch] = 0;
          promo_grants++;
          lanes_add(ch, HOLD_LANE, (s - k.index) & m, k.index + k.count, k.recovered, k.handle);
        end else g.action = ACT_HOLD;
      end else if (divert_seen(ch)) begin
        // The diversion will move E back, so nothing of the channel is decided on the old E.
        g.action = ACT_HOLD;
        if (k.is_release) flight_releases++;
        else flight_offers++;
      end else if (k.is_release) begin
        // A range that a copy filled first is answered DISCARD, winner or not.
        if (!is_before(ch, e, s)) g.action = ACT_DISCARD;
        else if (pending(ch) || in_line_lanes(ch)) begin
          g.action = ACT_HOLD;
          if (!pending(ch)) lane_releases++;
        end
        else begin
          g.action = ACT_DIRECT;
          g.seq = s;
          g.flags = {k.recovered, 2'b00};
          expect_seq[ch] = s;
          gap_pending[ch] = 1;
        end
      end else if (k.start) begin
        if (!draining[ch]) g.action = ACT_DISCARD;
        else if (!pending(ch) && !in_lanes_seen(ch)) begin
          g.action = ACT_DIRECT;
          g.seq = s;
          g.skip = k.index;
          g.flags = {k.recovered, 2'b10};
          expect_seq[ch] = fin;
          gap_pending[ch] = 0;
          draining[ch] = 0;
          lanes_add(ch, HOLD_LANE, (s - k.index) & m, k.index + k.count, k.recovered, k.handle);
          foreach (kept[j]) if (kept[j].channel == ch) kept[j].new_session = 0;
        end else g.action = ACT_HOLD;
      end else if (k.count == 0) begin
        // A held heartbeat never moves E. Hold offers it once the range before it is gone.
        if (is_before(ch, e, s)) g.action = ACT_HOLD;
      end else if (!is_before(ch, e, fin)) begin
        // A shadow offered with its check open needs that check still to come on its line.
        line = -1;
        for (int l = 0; l < LINES; l++)
          if (rec_open[l] && rec_role[l] == ROLE_HELD && rec_handle[l] == k.handle) line = l;
        if (owner >= 0 && is_before(ch, rec_d[owner], fin)) begin
          if (rec_role[owner] == ROLE_BEAT || !k.good && line < 0) g.action = ACT_HOLD;
          else begin
            g.action = ACT_SHADOW;
            g.winner = rec_handle[owner];
          end
        end else count_event(EV_DUPLICATE);
      end else if (!is_before(ch, e, s)) begin
        // An offer with its check open goes only while its line's check is still to come.
        line = -1;
        for (int l = 0; l < LINES; l++)
          if (rec_open[l] && rec_role[l] == ROLE_HELD && rec_handle[l] == k.handle) line = l;
        if (!k.good && line < 0) g.action = ACT_HOLD;
        else if (!pending(ch) && !(in_lanes_seen(ch) && last_lane[ch] != HOLD_LANE) &&
                 in_lanes[ch] < LANE_LIMIT) begin
          g.action = ACT_DIRECT;
          g.seq = e;
          g.skip = (k.index + int'((e - s) & m)) & 16'hFFFF;
          g.flags = {k.recovered, 1'b0, gap_pending[ch]};
          lanes_add(ch, HOLD_LANE, (s - k.index) & m, k.index + k.count, k.recovered, k.handle);
          if (!k.good) begin
            rec_role[line] = ROLE_HOLD_WINNER;
            rec_deliver[line] = 1;
            rec_first[line] = 0;
            rec_d[line] = e;
            rec_end[line] = fin;
            rec_restore[line] = e;
            rec_saved_gap[line] = gap_pending[ch];
            rec_keep_e[line] = 0;
          end
          expect_seq[ch] = fin;
          gap_pending[ch] = 0;
        end else g.action = ACT_HOLD;
      end else begin
        g.action = ACT_HOLD;
      end
      total_grants[g.action]++;
      grant_q.push_back(g);

      // hold side
      if (!k.is_release && i >= 0) begin
        case (g.action)
          ACT_DIRECT, ACT_DISCARD: kept.delete(i);
          ACT_SHADOW: begin
            kept[i].shadow = 1;
            kept[i].winner = g.winner;
          end
          default: kept[i].retry = t + 20;
        endcase
      end
    endfunction

    // ADMISSION REPORTS
    // Every diversion report, leading or follow, waits for a write slot two or more cycles
    // later. A lane's reports take slots in report order, one slot per cycle, lowest lane
    // first.
    function void admit(longint unsigned t, int lane, admit_t a);
      lane_entry_t p;
      if (lane_fifo[lane].size() == 0) return;
      p = lane_fifo[lane].pop_front();
      if (!a.divert) return;
      p.index = a.index;
      p.follow = a.follow;
      p.from = t + 2;
      divert_q[lane].push_back(p);
    endfunction

    // The rest of a diverted packet stays in hold from message index. A pending winner's
    // record ends there, so its bad check cancels only what the lane delivered.
    function void divert_rest(lane_entry_t p, int unsigned index, longint unsigned visible);
      int ch, owner;
      bit open;
      longint unsigned back;
      ch = p.channel;
      back = (p.first + index) & mask(ch);
      owner = winner_line(ch);
      open = owner >= 0 && rec_role[owner] != ROLE_BEAT && rec_handle[owner] == p.handle;
      if (open) rec_end[owner] = back;
      kept_add(p.handle, ch, back, p.count - index, open ? 0 : 1, p.recovered, 0, 0, 0, visible);
      kept[$].index = index;
    endfunction

    // The slot is taken at the end of cycle t, so not while a header or candidate of the
    // channel is in stage 0 or 1 of t, or a check is in stage 1 of t on a line whose record
    // names the channel as pending winner.
    function void divert_write(longint unsigned t, hdr_t hdr[SOURCES], cand_t cand);
      lane_entry_t p;
      int ch, owner, lane;
      longint unsigned back;
      bit busy_stage0;
      retire_follows();
      lane = -1;
      for (int l = 0; l < LANES && lane < 0; l++) begin
        if (divert_q[l].size() == 0 || divert_q[l][0].from > t) continue;
        ch = divert_q[l][0].channel;
        busy_stage0 = cand.valid && cand.channel == ch;
        for (int g = 0; g < SOURCES; g++) if (hdr[g].valid && hdr[g].channel == ch) busy_stage0 = 1;
        if (!busy_stage0 && !touched[ch]) lane = l;
      end
      if (lane < 0) return;
      p = divert_q[lane].pop_front();
      ch = p.channel;
      if (trace)
        $display("%0d: model slot lane %0d ch%0d %s index %0d%s%s", t, lane, ch,
                 p.follow ? (p.follow_ok ? "follow" : "follow as leading") : "leading", p.index,
                 p.failed ? " ignored" : "", ch == cleared_channel ? " reset" : "");

      // The channel reset completes in this cycle and its clear at the end of the cycle
      // wins over the write, so the diversion only leaves the slot.
      if (ch == cleared_channel) return;

      // A follow moves only its record end. One whose packet was decided after the last
      // write of its lane counts as a leading diversion from its skip.
      if (p.follow && p.follow_ok) begin
        if (!p.failed) divert_rest(p, p.index, t + 2);
        retire_follows();
        return;
      end
      if (p.failed) return;
      epoch[ch] = !epoch[ch];
      back = (p.first + p.index) & mask(ch);
      expect_seq[ch] = back;
      // The rest carries the gap flag only when the lane delivered none of the packet.
      gap_pending[ch] = (p.index == p.skip) ? p.gap_flag : 1'b0;
      wake_write[ch] = 1'b1;
      if (p.first_packet && p.index == p.skip && valid[ch] && !new_waiting[ch] && !draining[ch] &&
          !promo[ch]) begin
        promotions++;
        if (trace) $display("%0d: model promotion of ch%0d by a diversion", t, ch);
        promo[ch] = 1;
        promo_tentative[ch] = 0;
        promo_open[ch] = 0;
        gap_pending[ch] = 0;
      end
      // Any other pending winner of the channel was decided on an E that no longer holds.
      owner = winner_line(ch);
      if (owner >= 0 && !(rec_role[owner] != ROLE_BEAT && rec_handle[owner] == p.handle))
        rec_keep_e[owner] = 1'b1;
      if (p.lane < LINES) begin
        foreach (lane_fifo[p.lane][i]) if (lane_fifo[p.lane][i].channel == ch) lane_fifo[p.lane][i].follow_ok = 1;
        foreach (divert_q[p.lane][i]) if (divert_q[p.lane][i].channel == ch) divert_q[p.lane][i].follow_ok = 1;
      end
      divert_rest(p, p.index, t + 2);
      retire_follows();
    endfunction

    // A follow whose packet is no longer the pending winner retires without the slot, at the
    // head of its lane or right behind the leading diversion it follows. Its need of the slot
    // is judged again in every cycle on the records before the stage 1 writes of that cycle,
    // so a record whose check the previous step applied still counts.
    function bit follow_retires(int l, int i, bit is_follow);
      lane_entry_t p;
      p = divert_q[l][i];
      if (!p.follow || !is_follow) return 0;
      for (int r = 0; r < LINES; r++) begin
        if (rec_open[r] && rec_role[r] != ROLE_BEAT && rec_handle[r] == p.handle) return 0;
        if (rec_closed_step[r] + 1 == now && rec_closed_handle[r] == p.handle) return 0;
      end
      return 1;
    endfunction

    function void retire_follows();
      for (int l = 0; l < LANES; l++) begin
        while (divert_q[l].size() > 0) begin
          lane_entry_t head, next;
          bit lead_waits;
          head = divert_q[l][0];
          if (follow_retires(l, 0, head.follow_ok)) begin
            void'(divert_q[l].pop_front());
            if (trace) $display("%0d: model follow retires lane %0d ch%0d", now, l, head.channel);
            if (!head.failed) divert_rest(head, head.index, now + 2);
            continue;
          end
          if (divert_q[l].size() < 2) break;
          next = divert_q[l][1];
          lead_waits = !head.failed && head.channel == next.channel && !(head.follow && head.follow_ok);
          if (!follow_retires(l, 1, next.follow_ok || lead_waits)) break;
          divert_q[l].delete(1);
          if (trace) $display("%0d: model follow retires lane %0d ch%0d", now, l, next.channel);
          if (!next.failed) divert_rest(next, next.index, now + 2);
        end
      end
    endfunction

    // ONE CYCLE, in the order the arbiter applies it
    function void step(longint unsigned t, hdr_t hdr[SOURCES], fc_t fc[LINES], cand_t cand,
                       bit quiesce, bit [5:0] done_channel[$], admit_t admits[LANES],
                       admit_t admits_next[LANES], bit reset_request, int reset_request_channel,
                       bit lost_valid, bit [9:0] lost_handle, int lost_channel);
      event_t ev;
      bit was_active;
      bit own[LINES];
      bit [63:0] flight;
      now = t;
      for (int c = 0; c < CHANNELS; c++) wake_before[c] = wake_view(c);
      for (int e = 0; e < EV_N; e++) cycle_events[e] = 0;
      cycle_unmatched = 0;
      hdl_prune(t);
      hdl_refill(t);

      // channel reset completion, judged on state two cycles old
      was_active = reset_active;
      cleared_channel = -1;
      if (reset_active && !record_prev2[reset_channel] && in_lanes[reset_channel] == 0) begin
        clear_t cl;
        cleared_channel = reset_channel;
        valid[reset_channel] = 0;
        expect_seq[reset_channel] = 0;
        prev_ok[reset_channel] = 0;
        gap_pending[reset_channel] = 0;
        new_waiting[reset_channel] = 0;
        draining[reset_channel] = 0;
        new_open[reset_channel] = 0;
        epoch[reset_channel] = 0;
        promo[reset_channel] = 0;
        promo_tentative[reset_channel] = 0;
        promo_open[reset_channel] = 0;
        for (int i = kept.size() - 1; i >= 0; i--) if (kept[i].channel == reset_channel) kept.delete(i);
        reset_active = 0;
        cl.due = t + 1;
        cl.channel = reset_channel[5:0];
        clear_q.push_back(cl);
      end

      foreach (done_channel[j]) in_lanes[done_channel[j]]--;
      report_next = '0;
      for (int l = 0; l < LANES; l++)
        if (admits_next[l].valid && admits_next[l].divert) report_next[admits_next[l].channel] = 1'b1;
      // The last waiting diversion or follow of a channel that leaves at the end of t wakes
      // hold in t + 1, so it offers again what was held meanwhile. One that retires in the
      // cycle of its report never waited.
      flight = in_flight();
      if (clear_shown >= 0)
        for (int l = 0; l < LANES; l++)
          for (int i = divert_q[l].size() - 1; i >= 0; i--)
            if (divert_q[l][i].channel == clear_shown) begin
              if (trace) $display("%0d: model drops lane %0d ch%0d, channel reset", t, l, clear_shown);
              divert_q[l].delete(i);
            end
      clear_shown = cleared_channel;
      for (int l = 0; l < LANES; l++) if (admits[l].valid) admit(t, l, admits[l]);
      divert_write(t, hdr, cand);
      flight &= ~in_flight();
      for (int c = 0; c < CHANNELS; c++) if (flight[c]) wake_write[c] = 1'b1;

      // writes at the end of cycle t: arb_wake and the E read port show them in t + 1
      for (int c = 0; c < CHANNELS; c++) begin
        if (wake_view(c) != wake_before[c] || c == cleared_channel || wake_write[c]) begin
          wake_t w;
          w.due = t + 1;
          w.channel = c[5:0];
          wake_q.push_back(w);
        end
        wake_before[c] = wake_view(c);
        wake_write[c] = 0;
        touched[c] = 0;
        e_early[c] = expect_seq[c];
        valid_early[c] = valid[c];
        session_early[c] = draining[c] ? prev_session[c] : cur_session[c];
      end

      if (reset_request && !was_active) begin
        reset_active = 1;
        reset_channel = reset_request_channel;
      end

      for (int g = 0; g < SOURCES; g++) if (hdr[g].valid) touched[hdr[g].channel] = 1;
      if (cand.valid) touched[cand.channel] = 1;
      // any frame check on a line whose record is a pending winner holds back a diversion
      for (int l = 0; l < LINES; l++)
        if (fc[l].valid && rec_open[l] &&
            (rec_role[l] == ROLE_WINNER || rec_role[l] == ROLE_BEAT || rec_role[l] == ROLE_HOLD_WINNER))
          touched[rec_channel[l]] = 1;
      stale_port(t);
      // A lost report is applied before the frame checks of its cycle.
      if (lost_valid) shadow_lost(lost_handle, lost_channel);
      failing_now.delete();
      for (int l = 0; l < LINES; l++)
        if (fc[l].valid && fc[l].bad && rec_open[l] && rec_tag[l] == fc[l].tag && rec_role[l] == ROLE_SHADOW)
          failing_now.push_back(rec_handle[l]);
      for (int l = 0; l < LINES; l++) begin
        own[l] = hdr[l].valid && fc[l].valid && fc[l].tag == hdr[l].tag;
        if (fc[l].valid && !own[l]) frame_check(t, l, fc[l].tag, fc[l].bad, 0);
      end
      foreach (winners_good[i]) shadows_resolve(winners_good[i], 0);
      winners_good.delete();
      for (int l = 0; l < LINES; l++) begin
        if (hdr[l].valid) header(t, l, hdr[l], quiesce, own[l], fc[l].bad);
      end
      foreach (winners_good[i]) shadows_resolve(winners_good[i], 0);
      winners_good.delete();
      if (hdr[FIX].valid) header(t, FIX, hdr[FIX], quiesce, 0, 0);
      if (cand.valid) begin
        candidate(t, cand);
        port_stale = 0;
      end

      for (int c = 0; c < CHANNELS; c++) begin
        record_prev2[c] = record_prev1[c];
        record_prev1[c] = has_record(c);
      end
      ev.due = t + 2;
      for (int e = 0; e < EV_N; e++) ev.counts[e] = cycle_events[e];
      ev.unmatched = cycle_unmatched;
      event_q.push_back(ev);
      for (int c = 0; c < CHANNELS; c++) begin
        if (wake_view(c) != wake_before[c] || wake_late[c]) begin
          wake_t w;
          w.due = t + 2;
          w.channel = c[5:0];
          wake_q.push_back(w);
        end
        wake_late[c] = 0;
      end
    endfunction
  endclass

endpackage
