package arb_ref_pkg;

  localparam int LINES = 4;
  localparam int CHANNELS = 64;

  localparam bit [2:0] KIND_DATA = 3'd0;
  localparam bit [2:0] KIND_HEARTBEAT = 3'd1;
  localparam bit [2:0] KIND_EOS = 3'd2;
  localparam bit [2:0] KIND_PARITY = 3'd3;
  localparam bit [2:0] KIND_DROP = 3'd4;

  localparam bit [1:0] ACT_DISCARD = 2'd0;
  localparam bit [1:0] ACT_DIRECT = 2'd1;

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
    int counts[EV_N];
    int unmatched;  // REPLIES_UNMATCHED on fx_event
  } event_t;

  typedef struct {
    longint unsigned due;
    bit [5:0] channel;
  } clear_t;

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

    // Pending winner per channel
    bit pw[CHANNELS];
    int pw_line[CHANNELS];
    bit [3:0] pw_tag[CHANNELS];
    bit pw_deliver[CHANNELS];
    bit pw_first[CHANNELS];
    bit pw_switch[CHANNELS];
    longint unsigned pw_d[CHANNELS];
    longint unsigned pw_end[CHANNELS];
    longint unsigned pw_restore[CHANNELS];
    longint unsigned pw_time[CHANNELS];
    bit [79:0] pw_saved_prev[CHANNELS];
    bit pw_saved_prev_ok[CHANNELS];
    bit pw_saved_gap[CHANNELS];

    // Recovery-line filter
    bit [63:0] rec_open;
    bit unsolicited;
    int cycle_unmatched;
    int total_unmatched;

    // Channel reset
    bit reset_active;
    int reset_channel;
    bit pending_prev1[CHANNELS];  // pending winner after the previous cycle's items
    bit pending_prev2[CHANNELS];

    // Expected outputs
    dec_t dec_q[LINES][$];
    chk_t chk_q[LINES][$];
    event_t event_q[$];
    clear_t clear_q[$];
    int cycle_events[EV_N];
    int total_events[EV_N];

    function new();
      for (int c = 0; c < CHANNELS; c++) begin
        width[c] = 8;
        moff[c] = 20;
        lenfmt[c] = 2;
      end
      rec_open = '1;
      unsolicited = 0;
      total_unmatched = 0;
      reset_all();
    endfunction

    function void reset_all();
      for (int c = 0; c < CHANNELS; c++) begin
        valid[c] = 0;
        expect_seq[c] = 0;
        cur_session[c] = '0;
        prev_session[c] = '0;
        prev_ok[c] = 0;
        gap_pending[c] = 0;
        in_lanes[c] = 0;
        last_lane[c] = 0;
        pw[c] = 0;
        pending_prev1[c] = 0;
        pending_prev2[c] = 0;
      end
      reset_active = 0;
      reset_channel = 0;
    endfunction

    // Datapath clear in cycle t: expected outputs due after t are never sent.
    function void datapath_clear(longint unsigned t);
      for (int l = 0; l < LINES; l++) begin
        while (dec_q[l].size() > 0 && dec_q[l][$].due > t) void'(dec_q[l].pop_back());
        while (chk_q[l].size() > 0 && chk_q[l][$].due > t) void'(chk_q[l].pop_back());
      end
      while (event_q.size() > 0 && event_q[$].due > t) void'(event_q.pop_back());
      while (clear_q.size() > 0 && clear_q[$].due > t) void'(clear_q.pop_back());
      reset_all();
    endfunction

    function longint unsigned mask(int ch);
      if (width[ch] >= 8) return 64'hFFFF_FFFF_FFFF_FFFF;
      return (64'd1 << (8 * width[ch])) - 1;
    endfunction

    // Serial-number a < b at the channel's width
    function bit is_before(int ch, longint unsigned a, longint unsigned b);
      longint unsigned diff;
      diff = (a - b) & mask(ch);
      return diff[8*width[ch]-1];
    endfunction

    function bit line_busy(int line);
      for (int c = 0; c < CHANNELS; c++) if (pw[c] && pw_line[c] == line) return 1;
      return 0;
    endfunction

    function void count_event(int ev);
      cycle_events[ev]++;
      total_events[ev]++;
    endfunction

    // Apply a frame check. Returns nothing; queues a check result for a direct packet.
    function void frame_check(longint unsigned t, int line, bit [3:0] tag, bit bad, bit own);
      chk_t r;
      for (int c = 0; c < CHANNELS; c++) begin
        if (pw[c] && pw_line[c] == line && pw_tag[c] == tag) begin
          if (pw_deliver[c]) begin
            r.due = own ? t + 3 : t + 2;
            r.bad = bad;
            r.channel = c[5:0];
            r.first = pw_d[c];
            r.last_end = pw_end[c];
            r.time_stamp = pw_time[c];
            chk_q[line].push_back(r);
          end
          if (bad) begin
            gap_pending[c] = pw_saved_gap[c];
            if (pw_first[c]) valid[c] = 0;
            else expect_seq[c] = pw_restore[c];
            if (pw_switch[c]) begin
              cur_session[c] = prev_session[c];
              prev_session[c] = pw_saved_prev[c];
              prev_ok[c] = pw_saved_prev_ok[c];
            end
          end
          pw[c] = 0;
          return;
        end
      end
    endfunction

    function void header(longint unsigned t, int line, hdr_t h, bit quiesce, bit own, bit own_bad);
      dec_t d;
      int ch;
      longint unsigned m, s, e, fin;
      int unsigned c;
      bit can, is_beat, take, deliver, is_first, is_switch, in_order, gap_direct;
      ch = h.channel;
      m = mask(ch);
      is_beat = (h.kind == KIND_HEARTBEAT || h.kind == KIND_EOS);
      c = is_beat ? 0 : h.count;
      s = h.seq & m;
      fin = (s + c) & m;
      e = expect_seq[ch];

      d.due = t + 2;
      d.action = ACT_DISCARD;
      d.channel = h.channel;
      d.seq = s;
      d.skip = 0;
      d.count = h.count;
      d.plen = h.plen;
      d.poff = h.poff;
      d.moff = moff[ch];
      d.lenfmt = lenfmt[ch];
      d.seqw = width[ch];
      d.time_stamp = h.time_stamp;
      d.flags = {line == 3, 2'b00};

      take = 0;
      deliver = 0;
      is_first = 0;
      is_switch = 0;
      in_order = 0;
      gap_direct = 0;
      can = !pw[ch] && !(in_lanes[ch] > 0 && last_lane[ch] != line) && !line_busy(line);

      if (quiesce || h.kind == KIND_PARITY || h.kind == KIND_DROP) begin
        // discarded without an event
      end else if (reset_active && reset_channel == ch) begin
        count_event(EV_CHAN_RESET_DROP);
      end else if (line == 3 && h.kind == KIND_DATA && !unsolicited && !rec_open[ch]) begin
        cycle_unmatched++;
        total_unmatched++;
      end else if (is_beat) begin
        count_event(h.kind == KIND_HEARTBEAT ? EV_HEARTBEAT : EV_EOS);
        if (valid[ch] && h.session == cur_session[ch] && !pw[ch] && !line_busy(line) &&
            is_before(ch, e, s)) begin
          take = 1;
        end
      end else if (valid[ch] && prev_ok[ch] && h.session == prev_session[ch]) begin
        count_event(EV_OLD_SESSION);
      end else if (!valid[ch]) begin
        if (can) begin
          take = 1;
          deliver = 1;
          is_first = 1;
        end else count_event(EV_HOLD_DROP);
      end else if (h.session != cur_session[ch]) begin
        if (can) begin
          take = 1;
          deliver = 1;
          is_switch = 1;
          count_event(EV_SESSION);
        end else count_event(EV_HOLD_DROP);
      end else if (!is_before(ch, e, fin)) begin
        count_event(EV_DUPLICATE);
      end else if (!is_before(ch, e, s)) begin
        if (can) begin
          take = 1;
          deliver = 1;
          in_order = 1;
        end else count_event(EV_HOLD_DROP);
      end else begin
        if (can) begin
          take = 1;
          deliver = 1;
          gap_direct = 1;
        end else count_event(EV_HOLD_DROP);
      end

      if (deliver) begin
        count_event(EV_DIRECT);
        d.action = ACT_DIRECT;
        if (in_order) begin
          d.seq = e;
          d.skip = int'((e - s) & m & 64'hFFFF);
        end
        d.flags[1] = is_first || is_switch;
        d.flags[0] = gap_direct || (in_order && gap_pending[ch]);
        in_lanes[ch]++;
        last_lane[ch] = line;
      end
      dec_q[line].push_back(d);

      if (take) begin
        pw[ch] = 1;
        pw_line[ch] = line;
        pw_tag[ch] = h.tag;
        pw_deliver[ch] = deliver;
        pw_first[ch] = is_first;
        pw_switch[ch] = is_switch;
        pw_d[ch] = (is_first || is_switch) ? s : e;
        pw_end[ch] = fin;
        pw_restore[ch] = e;
        pw_time[ch] = h.time_stamp;
        pw_saved_prev[ch] = prev_session[ch];
        pw_saved_prev_ok[ch] = prev_ok[ch];
        pw_saved_gap[ch] = gap_pending[ch];
        expect_seq[ch] = fin;
        gap_pending[ch] = is_beat;
        if (is_first) begin
          valid[ch] = 1;
          cur_session[ch] = h.session;
          prev_ok[ch] = 0;
        end
        if (is_switch) begin
          prev_session[ch] = cur_session[ch];
          prev_ok[ch] = 1;
          cur_session[ch] = h.session;
        end
        if (own) frame_check(t, line, h.tag, own_bad, 1);
      end
    endfunction

    // One input cycle, in the order the arbiter applies it.
    function void step(longint unsigned t, hdr_t hdr[LINES], fc_t fc[LINES], bit quiesce,
                       bit [5:0] done_channel[$], bit reset_request, int reset_request_channel);
      event_t ev;
      bit was_active;
      bit own[LINES];
      for (int e = 0; e < EV_N; e++) cycle_events[e] = 0;
      cycle_unmatched = 0;

      // Channel reset completion, judged on state two cycles old
      was_active = reset_active;
      if (reset_active && !pending_prev2[reset_channel] && in_lanes[reset_channel] == 0) begin
        clear_t cl;
        valid[reset_channel] = 0;
        expect_seq[reset_channel] = 0;
        prev_ok[reset_channel] = 0;
        gap_pending[reset_channel] = 0;
        reset_active = 0;
        cl.due = t + 1;
        cl.channel = reset_channel[5:0];
        clear_q.push_back(cl);
      end

      foreach (done_channel[j]) in_lanes[done_channel[j]]--;

      if (reset_request && !was_active) begin
        reset_active = 1;
        reset_channel = reset_request_channel;
      end

      for (int l = 0; l < LINES; l++) begin
        own[l] = hdr[l].valid && fc[l].valid && fc[l].tag == hdr[l].tag;
        if (fc[l].valid && !own[l]) frame_check(t, l, fc[l].tag, fc[l].bad, 0);
      end
      for (int l = 0; l < LINES; l++) begin
        if (hdr[l].valid) header(t, l, hdr[l], quiesce, own[l], fc[l].bad);
      end

      for (int c = 0; c < CHANNELS; c++) begin
        pending_prev2[c] = pending_prev1[c];
        pending_prev1[c] = pw[c];
      end
      ev.due = t + 2;
      for (int e = 0; e < EV_N; e++) ev.counts[e] = cycle_events[e];
      ev.unmatched = cycle_unmatched;
      event_q.push_back(ev);
    endfunction
  endclass

endpackage
