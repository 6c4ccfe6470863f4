package arb_fix_model_pkg;

  localparam int LINES = 4;
  localparam int SOURCES = 5;  // lines 0 to 3, then the rebuilt packets
  localparam int FIX = 4;
  localparam int CHANNELS = 64;

  localparam bit [2:0] KIND_DATA = 3'd0;
  localparam bit [1:0] ACT_DISCARD = 2'd0;
  localparam bit [1:0] ACT_DIRECT = 2'd1;

  localparam int EV_DIRECT = 0;
  localparam int EV_DUPLICATE = 1;
  localparam int EV_OLD_SESSION = 2;
  localparam int EV_SESSION = 3;
  localparam int EV_HOLD_DROP = 6;
  localparam int EV_CHAN_RESET_DROP = 11;
  localparam int EV_COUNT = 13;

  typedef struct {
    bit valid;
    bit [2:0] kind;
    bit [5:0] channel;
    bit [79:0] session;
    longint unsigned seq;
    int unsigned count;
    int unsigned plen;
    int unsigned poff;
    longint unsigned stamp;
    bit [3:0] tag;
  } header_t;

  typedef struct {
    bit valid;
    bit bad;
    bit [3:0] tag;
  } check_t;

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
    longint unsigned stamp;
    bit [2:0] flags;  // recovered, session, gap
  } decision_t;

  typedef struct {
    longint unsigned due;
    bit bad;
    bit [5:0] channel;
    longint unsigned first;
    longint unsigned last;
    longint unsigned stamp;
  } result_t;

  typedef struct {
    longint unsigned due;
    int counts[EV_COUNT];
  } events_t;

  typedef struct {
    longint unsigned due;
    bit [5:0] channel;
  } chan_clear_t;

  class arb_fix_model;
    // PROFILE VIEW
    int unsigned width[CHANNELS];
    int unsigned moff[CHANNELS];
    int unsigned lenfmt[CHANNELS];

    // CHANNEL STATE
    bit known[CHANNELS];
    longint unsigned expected[CHANNELS];
    bit [79:0] session_now[CHANNELS];
    bit [79:0] session_old[CHANNELS];
    bit has_old[CHANNELS];
    bit gap_pending[CHANNELS];
    int lanes[CHANNELS];
    int lane[CHANNELS];

    // PENDING WINNERS, ONE PER LINE
    bit rec_open[LINES];
    bit [5:0] rec_channel[LINES];
    bit [3:0] rec_tag[LINES];
    bit rec_first[LINES];
    bit rec_switch[LINES];
    longint unsigned rec_d[LINES];
    longint unsigned rec_end[LINES];
    longint unsigned rec_restore[LINES];
    longint unsigned rec_stamp[LINES];
    bit [79:0] rec_saved_old[LINES];
    bit rec_saved_has_old[LINES];
    bit rec_saved_gap[LINES];

    // CHANNEL RESET
    bit resetting;
    int reset_channel;
    bit pending_1[CHANNELS];  // pending winner one and two cycles back
    bit pending_2[CHANNELS];

    // EXPECTED OUTPUTS
    decision_t dec_q[SOURCES][$];
    result_t res_q[SOURCES][$];
    events_t event_q[$];
    chan_clear_t clear_q[$];
    int now_events[EV_COUNT];
    int total_events[EV_COUNT];

    function new();
      for (int c = 0; c < CHANNELS; c++) begin
        width[c] = 8;
        moff[c] = 20;
        lenfmt[c] = 0;
      end
      for (int e = 0; e < EV_COUNT; e++) total_events[e] = 0;
      wipe();
    endfunction

    function void wipe();
      for (int c = 0; c < CHANNELS; c++) begin
        known[c] = 0;
        expected[c] = 0;
        session_now[c] = '0;
        session_old[c] = '0;
        has_old[c] = 0;
        gap_pending[c] = 0;
        lanes[c] = 0;
        lane[c] = 0;
        pending_1[c] = 0;
        pending_2[c] = 0;
      end
      for (int l = 0; l < LINES; l++) rec_open[l] = 0;
      resetting = 0;
      reset_channel = 0;
    endfunction

    // Datapath clear or reset in cycle t drops every output due after t.
    function void flush(longint unsigned t);
      for (int s = 0; s < SOURCES; s++) begin
        while (dec_q[s].size() > 0 && dec_q[s][$].due > t) void'(dec_q[s].pop_back());
        while (res_q[s].size() > 0 && res_q[s][$].due > t) void'(res_q[s].pop_back());
      end
      while (event_q.size() > 0 && event_q[$].due > t) void'(event_q.pop_back());
      while (clear_q.size() > 0 && clear_q[$].due > t) void'(clear_q.pop_back());
      wipe();
    endfunction

    function longint unsigned seq_mask(int ch);
      if (width[ch] < 1 || width[ch] >= 8) return '1;
      return (64'd1 << (8 * width[ch])) - 1;
    endfunction

    // Serial-number a < b; exactly half the space away counts as behind.
    function bit behind(int ch, longint unsigned a, longint unsigned b);
      longint unsigned diff;
      int top;
      top = (width[ch] < 1 || width[ch] >= 8) ? 63 : 8 * width[ch] - 1;
      diff = (a - b) & seq_mask(ch);
      return diff[top];
    endfunction

    function bit pending(int ch);
      for (int l = 0; l < LINES; l++) if (rec_open[l] && rec_channel[l] == ch) return 1;
      return 0;
    endfunction

    function void count(int ev);
      now_events[ev]++;
      total_events[ev]++;
    endfunction

    function void frame_check(longint unsigned t, int line, bit [3:0] tag, bit bad, bit own);
      result_t r;
      int ch;
      if (!rec_open[line] || rec_tag[line] != tag) return;
      ch = rec_channel[line];
      r.due = own ? t + 3 : t + 2;
      r.bad = bad;
      r.channel = ch[5:0];
      r.first = rec_d[line];
      r.last = rec_end[line];
      r.stamp = rec_stamp[line];
      res_q[line].push_back(r);
      if (bad) begin
        gap_pending[ch] = rec_saved_gap[line];
        if (rec_first[line]) known[ch] = 0;
        else expected[ch] = rec_restore[line];
        if (rec_switch[line]) begin
          session_now[ch] = session_old[ch];
          session_old[ch] = rec_saved_old[line];
          has_old[ch] = rec_saved_has_old[line];
        end
      end
      rec_open[line] = 0;
    endfunction

    // One header of source src (a line or the rebuilt packets).
    function void header(longint unsigned t, int src, header_t h, bit quiesce, bit own, bit own_bad);
      decision_t d;
      result_t r;
      int ch;
      longint unsigned m, s, fin, e;
      bit way_clear, direct, first, switched, in_order;

      ch = h.channel;
      m = seq_mask(ch);
      s = h.seq & m;
      fin = (s + h.count) & m;
      e = expected[ch];
      way_clear = !pending(ch) && !(lanes[ch] > 0 && lane[ch] != src) &&
                  !(src < LINES && rec_open[src]);

      d.due = t + 2;
      d.action = ACT_DISCARD;
      d.channel = ch[5:0];
      d.seq = s;
      d.skip = 0;
      d.count = h.count;
      d.plen = h.plen;
      d.poff = (src == FIX) ? 0 : h.poff;
      d.moff = moff[ch];
      d.lenfmt = lenfmt[ch];
      d.seqw = (width[ch] < 1 || width[ch] > 8) ? 8 : width[ch];
      d.stamp = h.stamp;
      d.flags = {src == 3 || src == FIX, 2'b00};
      direct = 0;
      first = 0;
      switched = 0;
      in_order = 0;

      // decision rules
      if (quiesce) begin
      end else if (resetting && reset_channel == ch) begin
        count(EV_CHAN_RESET_DROP);
      end else if (known[ch] && has_old[ch] && h.session == session_old[ch]) begin
        count(EV_OLD_SESSION);
      end else if (!known[ch]) begin
        if (way_clear) {direct, first} = 2'b11;
        else count(EV_HOLD_DROP);
      end else if (h.session != session_now[ch]) begin
        if (way_clear) begin
          {direct, switched} = 2'b11;
          count(EV_SESSION);
        end else count(EV_HOLD_DROP);
      end else if (!behind(ch, e, fin)) begin
        count(EV_DUPLICATE);
      end else if (!behind(ch, e, s)) begin
        if (way_clear) {direct, in_order} = 2'b11;
        else count(EV_HOLD_DROP);
      end else begin
        if (way_clear) direct = 1;
        else count(EV_HOLD_DROP);
      end

      // direct delivery
      if (direct) begin
        count(EV_DIRECT);
        d.action = ACT_DIRECT;
        if (in_order) begin
          d.seq = e;
          d.skip = int'((e - s) & m & 64'hFFFF);
        end
        d.flags[1] = first || switched;
        d.flags[0] = !(first || switched) && (!in_order || gap_pending[ch]);
        lanes[ch]++;
        lane[ch] = src;
      end
      dec_q[src].push_back(d);
      if (!direct) return;

      if (src < LINES) begin
        rec_open[src] = 1;
        rec_channel[src] = ch[5:0];
        rec_tag[src] = h.tag;
        rec_first[src] = first;
        rec_switch[src] = switched;
        rec_d[src] = (first || switched) ? s : e;
        rec_end[src] = fin;
        rec_restore[src] = e;
        rec_stamp[src] = h.stamp;
        rec_saved_old[src] = session_old[ch];
        rec_saved_has_old[src] = has_old[ch];
        rec_saved_gap[src] = gap_pending[ch];
      end else begin
        // A rebuilt packet passed its CRC, so its good result follows the decision.
        r.due = t + 3;
        r.bad = 0;
        r.channel = ch[5:0];
        r.first = (first || switched) ? s : e;
        r.last = fin;
        r.stamp = h.stamp;
        res_q[FIX].push_back(r);
      end
      expected[ch] = fin;
      gap_pending[ch] = 0;
      if (first) begin
        known[ch] = 1;
        session_now[ch] = h.session;
        has_old[ch] = 0;
      end
      if (switched) begin
        session_old[ch] = session_now[ch];
        has_old[ch] = 1;
        session_now[ch] = h.session;
      end
      if (src < LINES && own) frame_check(t, src, h.tag, own_bad, 1);
    endfunction

    // One input cycle: reset completion, msg_done, reset request, checks, then headers.
    function void step(longint unsigned t, header_t hdr[SOURCES], check_t fc[LINES], bit quiesce,
                       int done[$], bit reset_request, int reset_request_channel);
      events_t ev;
      bit was_resetting;
      bit own[LINES];
      for (int e = 0; e < EV_COUNT; e++) now_events[e] = 0;

      was_resetting = resetting;
      if (resetting && !pending_2[reset_channel] && lanes[reset_channel] == 0) begin
        chan_clear_t cl;
        known[reset_channel] = 0;
        expected[reset_channel] = 0;
        has_old[reset_channel] = 0;
        gap_pending[reset_channel] = 0;
        resetting = 0;
        cl.due = t + 1;
        cl.channel = reset_channel[5:0];
        clear_q.push_back(cl);
      end

      foreach (done[i]) lanes[done[i]]--;

      if (reset_request && !was_resetting) begin
        resetting = 1;
        reset_channel = reset_request_channel;
      end

      for (int l = 0; l < LINES; l++) begin
        own[l] = hdr[l].valid && fc[l].valid && fc[l].tag == hdr[l].tag;
        if (fc[l].valid && !own[l]) frame_check(t, l, fc[l].tag, fc[l].bad, 0);
      end
      for (int src = 0; src < SOURCES; src++) begin
        if (hdr[src].valid)
          header(t, src, hdr[src], quiesce, src < LINES && own[src], src < LINES && fc[src].bad);
      end

      for (int c = 0; c < CHANNELS; c++) begin
        pending_2[c] = pending_1[c];
        pending_1[c] = pending(c);
      end
      ev.due = t + 2;
      for (int e = 0; e < EV_COUNT; e++) ev.counts[e] = now_events[e];
      event_q.push_back(ev);
    endfunction
  endclass

endpackage
