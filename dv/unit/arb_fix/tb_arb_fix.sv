module tb_arb_fix;
  import arb_fix_model_pkg::*;

  /* verilator lint_off UNUSEDPARAM */
  `include "hfh_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int L = 4;

  // CLOCK AND DUT PORTS
  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic rst_n;
  logic clear;
  logic quiesce;
  logic [L-1:0] rx_hdr_valid;
  logic [L*3-1:0] rx_hdr_kind;
  logic [L*6-1:0] rx_hdr_channel;
  logic [L*80-1:0] rx_hdr_session;
  logic [L*64-1:0] rx_hdr_seq;
  logic [L*16-1:0] rx_hdr_count;
  logic [L*11-1:0] rx_hdr_plen;
  logic [L*3-1:0] rx_hdr_poff;
  logic [L*64-1:0] rx_hdr_time;
  logic [L*4-1:0] rx_hdr_tag;
  logic [L*32-1:0] rx_hdr_fec;
  logic [L-1:0] rx_fc_valid;
  logic [L-1:0] rx_fc_bad;
  logic [L*4-1:0] rx_fc_tag;
  logic [64*3-1:0] chan_prof;
  logic [8*HFH_PROF_W-1:0] prof;
  wire [L-1:0] arb_dec_valid;
  wire [L*2-1:0] arb_dec_action;
  wire [L*6-1:0] arb_dec_channel;
  wire [L*64-1:0] arb_dec_seq;
  wire [L*16-1:0] arb_dec_skip;
  wire [L*16-1:0] arb_dec_count;
  wire [L*11-1:0] arb_dec_plen;
  wire [L*3-1:0] arb_dec_poff;
  wire [L*8-1:0] arb_dec_moff;
  wire [L*4-1:0] arb_dec_lenfmt;
  wire [L*4-1:0] arb_dec_seqw;
  wire [L*64-1:0] arb_dec_time;
  wire [L*3-1:0] arb_dec_flags;
  wire [L-1:0] arb_chk_valid;
  wire [L-1:0] arb_chk_bad;
  wire [L*6-1:0] arb_chk_channel;
  wire [L*64-1:0] arb_chk_first;
  wire [L*64-1:0] arb_chk_end;
  wire [L*64-1:0] arb_chk_time;
  logic [5:0] msg_done_valid;
  logic [6*6-1:0] msg_done_channel;
  logic chan_rst_valid;
  logic [5:0] chan_rst_channel;
  wire chan_rst_busy;
  wire arb_chan_clear_valid;
  wire [5:0] arb_chan_clear_channel;
  logic [5:0] stat_channel;
  wire [63:0] stat_expect;
  wire [7:0] stat_state;
  wire [HFH_AM_EV_N*HFH_EV_CNT_W-1:0] arb_event;
  logic [63:0] req_chan_open;
  logic rec_unsolicited;
  logic [5:0] sess_rd_channel;
  wire [79:0] sess_rd_session;
  wire [HFH_FX_EV_N*HFH_EV_CNT_W-1:0] arb_fx_event;
  logic fix_hdr_valid;
  logic [2:0] fix_hdr_kind;
  logic [5:0] fix_hdr_channel;
  logic [79:0] fix_hdr_session;
  logic [63:0] fix_hdr_seq;
  logic [15:0] fix_hdr_count;
  logic [10:0] fix_hdr_plen;
  logic [63:0] fix_hdr_time;
  wire fix_hdr_ready;
  wire fix_dec_valid;
  wire [1:0] fix_dec_action;
  wire [9:0] fix_dec_handle;
  wire [5:0] fix_dec_channel;
  wire [63:0] fix_dec_seq;
  wire [15:0] fix_dec_skip;
  wire [15:0] fix_dec_count;
  wire [10:0] fix_dec_plen;
  wire [2:0] fix_dec_poff;
  wire [7:0] fix_dec_moff;
  wire [3:0] fix_dec_lenfmt;
  wire [3:0] fix_dec_seqw;
  wire [63:0] fix_dec_time;
  wire [2:0] fix_dec_flags;
  wire fix_chk_valid;
  wire fix_chk_bad;
  wire [5:0] fix_chk_channel;
  wire [63:0] fix_chk_first;
  wire [63:0] fix_chk_end;
  wire [63:0] fix_chk_time;

  hfh_arb dut (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .quiesce(quiesce),
      .rx_hdr_valid(rx_hdr_valid),
      .rx_hdr_kind(rx_hdr_kind),
      .rx_hdr_channel(rx_hdr_channel),
      .rx_hdr_session(rx_hdr_session),
      .rx_hdr_seq(rx_hdr_seq),
      .rx_hdr_count(rx_hdr_count),
      .rx_hdr_plen(rx_hdr_plen),
      .rx_hdr_poff(rx_hdr_poff),
      .rx_hdr_time(rx_hdr_time),
      .rx_hdr_tag(rx_hdr_tag),
      .rx_hdr_fec(rx_hdr_fec),
      .rx_fc_valid(rx_fc_valid),
      .rx_fc_bad(rx_fc_bad),
      .rx_fc_tag(rx_fc_tag),
      .chan_prof(chan_prof),
      .prof(prof),
      .arb_dec_valid(arb_dec_valid),
      .arb_dec_action(arb_dec_action),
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
      .arb_chk_valid(arb_chk_valid),
      .arb_chk_bad(arb_chk_bad),
      .arb_chk_channel(arb_chk_channel),
      .arb_chk_first(arb_chk_first),
      .arb_chk_end(arb_chk_end),
      .arb_chk_time(arb_chk_time),
      .msg_done_valid(msg_done_valid),
      .msg_done_channel(msg_done_channel),
      .chan_rst_valid(chan_rst_valid),
      .chan_rst_channel(chan_rst_channel),
      .chan_rst_busy(chan_rst_busy),
      .arb_chan_clear_valid(arb_chan_clear_valid),
      .arb_chan_clear_channel(arb_chan_clear_channel),
      .stat_channel(stat_channel),
      .stat_expect(stat_expect),
      .stat_state(stat_state),
      .arb_event(arb_event),
      .req_chan_open(req_chan_open),
      .rec_unsolicited(rec_unsolicited),
      .sess_rd_channel(sess_rd_channel),
      .sess_rd_session(sess_rd_session),
      .arb_fx_event(arb_fx_event),
      .fix_hdr_valid(fix_hdr_valid),
      .fix_hdr_ready(fix_hdr_ready),
      .fix_hdr_kind(fix_hdr_kind),
      .fix_hdr_channel(fix_hdr_channel),
      .fix_hdr_session(fix_hdr_session),
      .fix_hdr_seq(fix_hdr_seq),
      .fix_hdr_count(fix_hdr_count),
      .fix_hdr_plen(fix_hdr_plen),
      .fix_hdr_time(fix_hdr_time),
      .fix_dec_valid(fix_dec_valid),
      .fix_dec_action(fix_dec_action),
      .fix_dec_handle(fix_dec_handle),
      .fix_dec_channel(fix_dec_channel),
      .fix_dec_seq(fix_dec_seq),
      .fix_dec_skip(fix_dec_skip),
      .fix_dec_count(fix_dec_count),
      .fix_dec_plen(fix_dec_plen),
      .fix_dec_poff(fix_dec_poff),
      .fix_dec_moff(fix_dec_moff),
      .fix_dec_lenfmt(fix_dec_lenfmt),
      .fix_dec_seqw(fix_dec_seqw),
      .fix_dec_time(fix_dec_time),
      .fix_dec_flags(fix_dec_flags),
      .fix_chk_valid(fix_chk_valid),
      .fix_chk_bad(fix_chk_bad),
      .fix_chk_channel(fix_chk_channel),
      .fix_chk_first(fix_chk_first),
      .fix_chk_end(fix_chk_end),
      .fix_chk_time(fix_chk_time)
  );

  // TESTBENCH STATE
  arb_fix_model model;
  longint unsigned cycle;
  longint unsigned max_cycles;
  int errors;
  int checks;
  string test_name;
  string res_path;
  int unsigned rng_state;
  bit running;
  bit rst_next, rst_prev;
  bit clear_next, clear_prev;
  bit quiesce_next;
  bit [5:0] stat_next;

  header_t line_hdr[L];
  bit [3:0] next_tag[L];
  typedef struct {
    longint unsigned at;
    bit bad;
    bit [3:0] tag;
  } check_plan_t;
  check_plan_t check_plan[L][$];
  bit reset_request;
  int reset_request_channel;

  // Rebuilt headers wait here until the arbiter takes them.
  typedef struct {
    header_t hdr;
    longint unsigned offered;
  } fix_offer_t;
  fix_offer_t fix_q[$];
  longint unsigned fix_offers;
  longint unsigned fix_taken;
  longint unsigned fix_wait_max;
  longint unsigned fix_last_taken;
  longint unsigned fix_busy_cycles;  // cycles a header waited on a line header

  // Hand-written expectations: lines by due cycle, the fix lane by order.
  typedef struct {
    longint unsigned due;
    int action;  // -1 matches any action
    longint unsigned seq;
    int skip;
    int flags;
  } hand_t;
  hand_t hand_q[SOURCES][$];

  // Message unit model, one queue of direct packets per source
  typedef struct {
    bit [5:0] channel;
    longint unsigned finish;
    bit checked;
    bit bad;
    longint unsigned checked_at;
  } lane_pkt_t;
  lane_pkt_t lane_q[SOURCES][$];
  longint unsigned lane_finish[SOURCES];
  bit lane_stop[SOURCES];
  int lat_min;
  int lat_max;

  // Expected state read through stat_channel
  bit stat_known;
  longint unsigned stat_e;
  bit stat_pending;
  int stat_lanes;
  bit stat_resetting;

  int dec_seen[SOURCES];
  int direct_seen[SOURCES];
  int res_seen[SOURCES];

  // RANDOM
  function automatic int unsigned rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int unsigned urand(int unsigned n);
    return (n == 0) ? 0 : rnd() % n;
  endfunction

  function automatic void fail(string msg);
    errors++;
    if (errors <= 25) $display("ERROR cycle %0d: %s", cycle, msg);
  endfunction

  // PROFILES
  // Profile p has sequence width p bytes, profile 0 eight.
  function automatic int prof_width(int p);
    return (p == 0) ? 8 : p;
  endfunction

  function automatic logic [HFH_PROF_W-1:0] make_prof(int p);
    logic [HFH_PROF_W-1:0] f;
    f = '0;
    f[HFH_PF_SESS_W+:4] = 4'd10;
    f[HFH_PF_SEQ_OFF+:8] = 8'd10;
    f[HFH_PF_SEQ_W+:4] = 4'(prof_width(p));
    f[HFH_PF_CNT_OFF+:8] = 8'd18;
    f[HFH_PF_CNT_W+:2] = 2'd2;
    f[HFH_PF_MSG_OFF+:8] = 8'(24 + p);
    f[HFH_PF_LEN_W+:2] = 2'(1 + p % 2);
    f[HFH_PF_LEN_LE] = p[0];
    f[HFH_PF_LEN_INCL] = p[1];
    f[HFH_PF_EOS_EN] = 1'b1;
    f[HFH_PF_EOS_VAL+:16] = 16'hFFFF;
    return f;
  endfunction

  task automatic set_profile(int ch, int p);
    chan_prof[ch*3+:3] = p[2:0];
    model.width[ch] = prof_width(p);
    model.moff[ch] = 24 + p;
    model.lenfmt[ch] = {p[1], p[0], 2'(1 + p % 2)};
  endtask

  // SCOREBOARD
  function automatic void compare_decision(int src, bit valid, bit [1:0] action, bit [5:0] channel,
                                           longint unsigned seq, int skip, int count, int plen,
                                           int poff, int moff, int lenfmt, int seqw,
                                           longint unsigned stamp, bit [2:0] flags);
    decision_t e;
    while (model.dec_q[src].size() > 0 && model.dec_q[src][0].due < cycle) begin
      fail($sformatf("source %0d: decision due at %0d missing", src, model.dec_q[src][0].due));
      void'(model.dec_q[src].pop_front());
    end
    if (model.dec_q[src].size() > 0 && model.dec_q[src][0].due == cycle) begin
      e = model.dec_q[src].pop_front();
      checks++;
      if (!valid) fail($sformatf("source %0d: no decision, expected channel %0d", src, e.channel));
      else if (action !== e.action || channel !== e.channel || count !== e.count ||
               plen !== e.plen || poff !== e.poff || moff !== e.moff || lenfmt !== e.lenfmt ||
               seqw !== e.seqw || stamp !== e.stamp)
        fail($sformatf("source %0d: decision act %0d ch %0d cnt %0d poff %0d, expected act %0d ch %0d cnt %0d poff %0d",
                       src, action, channel, count, poff, e.action, e.channel, e.count, e.poff));
      else if (e.action == ACT_DIRECT && (seq !== e.seq || skip !== e.skip || flags !== e.flags))
        fail($sformatf("source %0d ch %0d: direct seq %0d skip %0d flags %b, expected seq %0d skip %0d flags %b",
                       src, e.channel, seq, skip, flags, e.seq, e.skip, e.flags));
    end else if (valid !== 1'b0) begin
      fail($sformatf("source %0d: unexpected decision act %0d ch %0d seq %0d", src, action,
                     channel, seq));
    end

    if (valid === 1'b1 && hand_q[src].size() > 0 && (src == FIX || hand_q[src][0].due == cycle)) begin
      hand_t h;
      h = hand_q[src].pop_front();
      checks++;
      if (h.action >= 0 && action !== h.action[1:0])
        fail($sformatf("source %0d: hand check: action %0d, expected %0d", src, action, h.action));
      else if (h.action == ACT_DIRECT && (seq !== h.seq || (h.skip >= 0 && skip !== h.skip) ||
               (h.flags >= 0 && flags !== h.flags[2:0])))
        fail($sformatf("source %0d: hand check: seq %0d skip %0d flags %b, expected %0d %0d %b",
                       src, seq, skip, flags, h.seq, h.skip, h.flags[2:0]));
    end else if (src != FIX && hand_q[src].size() > 0 && hand_q[src][0].due <= cycle) begin
      fail($sformatf("source %0d: hand check due at %0d saw no decision", src, hand_q[src][0].due));
      void'(hand_q[src].pop_front());
    end
  endfunction

  function automatic void compare_result(int src, bit valid, bit bad, bit [5:0] channel,
                                         longint unsigned first, longint unsigned last,
                                         longint unsigned stamp);
    result_t e;
    while (model.res_q[src].size() > 0 && model.res_q[src][0].due < cycle) begin
      fail($sformatf("source %0d: check result due at %0d missing", src, model.res_q[src][0].due));
      void'(model.res_q[src].pop_front());
    end
    if (model.res_q[src].size() > 0 && model.res_q[src][0].due == cycle) begin
      e = model.res_q[src].pop_front();
      checks++;
      if (!valid) fail($sformatf("source %0d: no check result for channel %0d", src, e.channel));
      else if (bad !== e.bad || channel !== e.channel || stamp !== e.stamp ||
               (e.bad && (first !== e.first || last !== e.last)))
        fail($sformatf("source %0d: result bad %0d ch %0d [%0d,%0d), expected bad %0d ch %0d [%0d,%0d)",
                       src, bad, channel, first, last, e.bad, e.channel, e.first, e.last));
    end else if (valid !== 1'b0) begin
      fail($sformatf("source %0d: unexpected check result", src));
    end
  endfunction

  task automatic score();
    for (int l = 0; l < L; l++) begin
      compare_decision(l, arb_dec_valid[l], arb_dec_action[l*2+:2], arb_dec_channel[l*6+:6],
                       arb_dec_seq[l*64+:64], arb_dec_skip[l*16+:16], arb_dec_count[l*16+:16],
                       arb_dec_plen[l*11+:11], arb_dec_poff[l*3+:3], arb_dec_moff[l*8+:8],
                       arb_dec_lenfmt[l*4+:4], arb_dec_seqw[l*4+:4], arb_dec_time[l*64+:64],
                       arb_dec_flags[l*3+:3]);
      compare_result(l, arb_chk_valid[l], arb_chk_bad[l], arb_chk_channel[l*6+:6],
                     arb_chk_first[l*64+:64], arb_chk_end[l*64+:64], arb_chk_time[l*64+:64]);
    end
    compare_decision(FIX, fix_dec_valid, fix_dec_action, fix_dec_channel, fix_dec_seq, fix_dec_skip,
                     fix_dec_count, fix_dec_plen, fix_dec_poff, fix_dec_moff, fix_dec_lenfmt,
                     fix_dec_seqw, fix_dec_time, fix_dec_flags);
    compare_result(FIX, fix_chk_valid, fix_chk_bad, fix_chk_channel, fix_chk_first, fix_chk_end,
                   fix_chk_time);
    if (fix_dec_valid === 1'b1 && fix_dec_handle !== '0) fail("fix_dec_handle not zero");
    if (fix_chk_valid === 1'b1 && fix_chk_bad !== 1'b0) fail("bad check result on the fix lane");

    // counter events
    while (model.event_q.size() > 0 && model.event_q[0].due < cycle) void'(model.event_q.pop_front());
    begin
      int want[EV_COUNT];
      for (int e = 0; e < EV_COUNT; e++) want[e] = 0;
      if (model.event_q.size() > 0 && model.event_q[0].due == cycle) begin
        events_t ev;
        ev = model.event_q.pop_front();
        want = ev.counts;
      end
      for (int e = 0; e < EV_COUNT; e++)
        if (arb_event[e*3+:3] !== want[e][2:0])
          fail($sformatf("event %0d: count %0d, expected %0d", e, arb_event[e*3+:3], want[e]));
      if (arb_fx_event !== '0) fail("arb_fx_event not zero");
    end

    // channel clear
    if (model.clear_q.size() > 0 && model.clear_q[0].due == cycle) begin
      chan_clear_t cl;
      cl = model.clear_q.pop_front();
      checks++;
      if (arb_chan_clear_valid !== 1'b1 || arb_chan_clear_channel !== cl.channel)
        fail($sformatf("channel clear of %0d missing", cl.channel));
    end else if (arb_chan_clear_valid !== 1'b0) begin
      fail("unexpected channel clear");
    end
  endtask

  // MESSAGE UNIT MODEL
  task automatic lanes_observe();
    bit dec_valid[SOURCES];
    bit [1:0] dec_action[SOURCES];
    bit [5:0] dec_channel[SOURCES];
    bit res_valid[SOURCES];
    bit res_bad[SOURCES];
    for (int l = 0; l < L; l++) begin
      dec_valid[l] = arb_dec_valid[l];
      dec_action[l] = arb_dec_action[l*2+:2];
      dec_channel[l] = arb_dec_channel[l*6+:6];
      res_valid[l] = arb_chk_valid[l];
      res_bad[l] = arb_chk_bad[l];
    end
    dec_valid[FIX] = fix_dec_valid;
    dec_action[FIX] = fix_dec_action;
    dec_channel[FIX] = fix_dec_channel;
    res_valid[FIX] = fix_chk_valid;
    res_bad[FIX] = fix_chk_bad;

    for (int s = 0; s < SOURCES; s++) begin
      if (res_valid[s]) begin
        int n;
        res_seen[s]++;
        n = lane_q[s].size();
        if (n == 0 || lane_q[s][n-1].checked) fail($sformatf("source %0d: check result with no open packet", s));
        else begin
          lane_q[s][n-1].checked = 1;
          lane_q[s][n-1].bad = res_bad[s];
          lane_q[s][n-1].checked_at = cycle;
        end
      end
      if (dec_valid[s]) begin
        dec_seen[s]++;
        if (dec_action[s] == ACT_DIRECT) begin
          lane_pkt_t p;
          direct_seen[s]++;
          p.channel = dec_channel[s];
          p.finish = cycle + lat_min + urand(lat_max - lat_min + 1);
          if (p.finish <= lane_finish[s]) p.finish = lane_finish[s] + 1;
          lane_finish[s] = p.finish;
          p.checked = 0;
          p.bad = 0;
          p.checked_at = 0;
          lane_q[s].push_back(p);
        end
      end
    end
  endtask

  task automatic lanes_done(ref int done[$]);
    msg_done_valid = '0;
    msg_done_channel = '0;
    for (int s = 0; s < SOURCES; s++) begin
      if (!lane_stop[s] && lane_q[s].size() > 0 && lane_q[s][0].checked &&
          cycle >= lane_q[s][0].finish && cycle >= lane_q[s][0].checked_at + 1 + lane_q[s][0].bad) begin
        lane_pkt_t p;
        p = lane_q[s].pop_front();
        msg_done_valid[s] = 1'b1;
        msg_done_channel[s*6+:6] = p.channel;
        done.push_back(p.channel);
      end
    end
  endtask

  function automatic void flush(longint unsigned t);
    model.flush(t);
    for (int s = 0; s < SOURCES; s++) begin
      lane_q[s].delete();
      lane_finish[s] = 0;
      while (hand_q[s].size() > 0 && (s == FIX || hand_q[s][$].due > t)) void'(hand_q[s].pop_back());
    end
    for (int l = 0; l < L; l++) check_plan[l].delete();
  endfunction

  // ONE CYCLE
  // Inputs change at the falling edge. The handshake and the model step wait half a
  // cycle more, so fix_hdr_ready has settled on the new inputs.
  task automatic cycle_work();
    int done[$];
    check_t fc[L];
    header_t hdr[SOURCES];
    bit offer;
    bit want_ready;

    score();
    lanes_observe();
    rst_n = rst_next;
    clear = clear_next;
    quiesce = quiesce_next;
    stat_channel = stat_next;
    if ((!rst_n && rst_prev) || (clear && !clear_prev)) flush(cycle);
    rst_prev = rst_n;
    clear_prev = clear;
    lanes_done(done);

    // line headers and frame checks
    for (int l = 0; l < L; l++) begin
      fc[l] = '{valid: 0, bad: 0, tag: 0};
      if (check_plan[l].size() > 0 && check_plan[l][0].at == cycle) begin
        check_plan_t c;
        c = check_plan[l].pop_front();
        fc[l] = '{valid: 1, bad: c.bad, tag: c.tag};
      end
      if (check_plan[l].size() > 0 && check_plan[l][0].at <= cycle)
        fail("two frame checks of one line in a cycle");
      hdr[l] = line_hdr[l];
      rx_hdr_valid[l] = line_hdr[l].valid;
      rx_hdr_kind[l*3+:3] = line_hdr[l].kind;
      rx_hdr_channel[l*6+:6] = line_hdr[l].channel;
      rx_hdr_session[l*80+:80] = line_hdr[l].session;
      rx_hdr_seq[l*64+:64] = line_hdr[l].seq;
      rx_hdr_count[l*16+:16] = line_hdr[l].count[15:0];
      rx_hdr_plen[l*11+:11] = line_hdr[l].plen[10:0];
      rx_hdr_poff[l*3+:3] = line_hdr[l].poff[2:0];
      rx_hdr_time[l*64+:64] = line_hdr[l].stamp;
      rx_hdr_tag[l*4+:4] = line_hdr[l].tag;
      rx_hdr_fec[l*32+:32] = '0;
      rx_fc_valid[l] = fc[l].valid;
      rx_fc_bad[l] = fc[l].bad;
      rx_fc_tag[l*4+:4] = fc[l].tag;
    end

    // rebuilt header offer
    offer = fix_q.size() > 0 && fix_q[0].offered <= cycle;
    fix_hdr_valid = offer;
    if (offer) begin
      fix_hdr_kind = fix_q[0].hdr.kind;
      fix_hdr_channel = fix_q[0].hdr.channel;
      fix_hdr_session = fix_q[0].hdr.session;
      fix_hdr_seq = fix_q[0].hdr.seq;
      fix_hdr_count = fix_q[0].hdr.count[15:0];
      fix_hdr_plen = fix_q[0].hdr.plen[10:0];
      fix_hdr_time = fix_q[0].hdr.stamp;
    end else begin
      fix_hdr_kind = 3'(rnd());
      fix_hdr_channel = 6'(rnd());
      fix_hdr_session = {rnd(), rnd(), rnd()};
      fix_hdr_seq = {rnd(), rnd()};
      fix_hdr_count = 16'(rnd());
      fix_hdr_plen = 11'(rnd());
      fix_hdr_time = {rnd(), rnd()};
    end
    chan_rst_valid = reset_request;
    chan_rst_channel = reset_request_channel[5:0];

    #0.5;
    want_ready = rst_n && !clear && !quiesce && rx_hdr_valid == '0;
    // Ready may depend on valid, so while nothing is offered it is only checked low.
    if (offer ? fix_hdr_ready !== want_ready : fix_hdr_ready === 1'b1 && !want_ready)
      fail($sformatf("fix_hdr_ready %b, expected %b (rst_n %b clear %b quiesce %b headers %b)",
                     fix_hdr_ready, want_ready, rst_n, clear, quiesce, rx_hdr_valid));
    hdr[FIX].valid = 0;
    if (offer && fix_hdr_ready === 1'b1) begin
      fix_offer_t o;
      o = fix_q.pop_front();
      hdr[FIX] = o.hdr;
      hdr[FIX].valid = 1;
      fix_taken++;
      fix_last_taken = cycle;
      if (cycle - o.offered > fix_wait_max) fix_wait_max = cycle - o.offered;
    end else if (offer && rx_hdr_valid != '0) begin
      fix_busy_cycles++;
    end

    stat_known = model.known[stat_next];
    stat_e = model.expected[stat_next];
    stat_pending = model.pending(stat_next);
    stat_lanes = model.lanes[stat_next];
    stat_resetting = model.resetting && model.reset_channel == stat_next;
    if (rst_n && !clear) model.step(cycle, hdr, fc, quiesce, done, reset_request, reset_request_channel);

    for (int l = 0; l < L; l++) line_hdr[l].valid = 0;
    reset_request = 0;
    cycle++;
  endtask

  always @(negedge clk) if (running) cycle_work();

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
  // Header on a line in the coming cycle. The check follows after check_delay cycles, or
  // is left to check_line when check_delay is negative.
  function automatic bit [3:0] line_send(int line, int ch, bit [79:0] session, longint unsigned seq,
                                         int unsigned count, bit bad = 0, int check_delay = 2);
    header_t h;
    if (line_hdr[line].valid) fail("two headers of one line in a cycle");
    h.valid = 1;
    h.kind = KIND_DATA;
    h.channel = ch[5:0];
    h.session = session;
    h.seq = seq;
    h.count = count;
    h.plen = 24 + urand(1400);
    h.poff = urand(8);
    h.stamp = {32'h5000_0000 + cycle[31:0], rnd()};
    h.tag = next_tag[line];
    next_tag[line]++;
    line_hdr[line] = h;
    if (check_delay >= 0) check_line(line, h.tag, bad, check_delay);
    return h.tag;
  endfunction

  function automatic void line_data(int line, int ch, bit [79:0] session, longint unsigned seq,
                                    int unsigned count, bit bad = 0, int check_delay = 2);
    void'(line_send(line, ch, session, seq, count, bad, check_delay));
  endfunction

  function automatic void check_line(int line, bit [3:0] tag, bit bad, int delay = 0);
    check_plan_t c;
    c.at = cycle + delay;
    c.bad = bad;
    c.tag = tag;
    check_plan[line].push_back(c);
  endfunction

  // Rebuilt header offered from the coming cycle on, held until taken.
  function automatic void fix_send(int ch, bit [79:0] session, longint unsigned seq, int unsigned count,
                                   int delay = 0);
    fix_offer_t o;
    o.hdr.valid = 1;
    o.hdr.kind = KIND_DATA;
    o.hdr.channel = ch[5:0];
    o.hdr.session = session;
    o.hdr.seq = seq;
    o.hdr.count = count;
    o.hdr.plen = 24 + urand(1400);
    o.hdr.poff = 0;
    o.hdr.stamp = {32'h6000_0000 + cycle[31:0], rnd()};
    o.hdr.tag = 0;
    o.offered = cycle + delay;
    fix_q.push_back(o);
    fix_offers++;
  endfunction

  function automatic void expect_line(int line, int action, longint unsigned seq = 0, int skip = -1,
                                      int flags = -1);
    hand_q[line].push_back('{due: cycle + 2, action: action, seq: seq, skip: skip, flags: flags});
  endfunction

  function automatic void expect_fix(int action, longint unsigned seq = 0, int skip = -1,
                                     int flags = -1);
    hand_q[FIX].push_back('{due: 0, action: action, seq: seq, skip: skip, flags: flags});
  endfunction

  function automatic void channel_reset(int ch);
    reset_request = 1;
    reset_request_channel = ch;
  endfunction

  task automatic wait_fix_taken();
    int n;
    n = 0;
    while (fix_q.size() > 0 && n < 1000) begin
      tick();
      n++;
    end
    if (fix_q.size() > 0) fail("rebuilt header never taken");
  endtask

  // Reads the channel state through stat_channel and compares with the model and the
  // given values.
  task automatic check_stat(int ch, int want_known = -1, longint want_expect = -1, int want_lanes = -1);
    idle(3);
    stat_next = ch[5:0];
    tick();
    #0.6;
    checks++;
    if (stat_state[0] !== stat_known)
      fail($sformatf("channel %0d: state valid %0d, model %0d", ch, stat_state[0], stat_known));
    if (stat_known && stat_expect !== stat_e)
      fail($sformatf("channel %0d: E %0d, model %0d", ch, stat_expect, stat_e));
    if (stat_state[1] !== stat_resetting)
      fail($sformatf("channel %0d: resetting %0d, model %0d", ch, stat_state[1], stat_resetting));
    if (stat_state[2] !== stat_pending)
      fail($sformatf("channel %0d: pending %0d, model %0d", ch, stat_state[2], stat_pending));
    if (stat_state[5:3] !== ((stat_lanes > 7) ? 3'd7 : 3'(stat_lanes)))
      fail($sformatf("channel %0d: packets in lanes %0d, model %0d", ch, stat_state[5:3], stat_lanes));
    if (want_known >= 0 && stat_state[0] !== want_known[0])
      fail($sformatf("channel %0d: state valid %0d, expected %0d", ch, stat_state[0], want_known));
    if (want_expect >= 0 && stat_expect !== want_expect)
      fail($sformatf("channel %0d: E %0d, expected %0d", ch, stat_expect, want_expect));
    if (want_lanes >= 0 && stat_state[5:3] !== want_lanes[2:0])
      fail($sformatf("channel %0d: packets in lanes %0d, expected %0d", ch, stat_state[5:3], want_lanes));
  endtask

  task automatic drain();
    int n;
    bit busy;
    n = 0;
    busy = 1;
    for (int s = 0; s < SOURCES; s++) lane_stop[s] = 0;
    while (busy && n < 3000) begin
      busy = fix_q.size() > 0;
      for (int s = 0; s < SOURCES; s++) if (lane_q[s].size() > 0) busy = 1;
      for (int l = 0; l < L; l++) if (check_plan[l].size() > 0) busy = 1;
      tick();
      n++;
    end
    idle(6);
  endtask

  task automatic finish_test();
    int fd;
    string verdict;
    if (fix_q.size() != 0) fail($sformatf("%0d rebuilt headers never taken", fix_q.size()));
    for (int s = 0; s < SOURCES; s++)
      if (model.dec_q[s].size() != 0 || model.res_q[s].size() != 0)
        fail($sformatf("source %0d: expected outputs never seen", s));
    for (int s = 0; s < SOURCES; s++) begin
      if (lane_q[s].size() != 0) fail($sformatf("source %0d: %0d packets never done", s, lane_q[s].size()));
      if (hand_q[s].size() != 0) fail($sformatf("source %0d: %0d hand checks left", s, hand_q[s].size()));
    end
    if (checks == 0) fail("nothing was checked");
    if (fix_taken == 0) fail("no rebuilt header was taken");
    verdict = (errors == 0) ? "PASS" : $sformatf("FAIL %0d errors", errors);
    $display("fix: %0d offered, %0d taken, %0d decisions, %0d direct, %0d results, longest wait %0d, %0d cycles blocked by line headers",
             fix_offers, fix_taken, dec_seen[FIX], direct_seen[FIX], res_seen[FIX], fix_wait_max,
             fix_busy_cycles);
    $display("events: direct %0d duplicate %0d old session %0d session %0d hold drop %0d reset drop %0d",
             model.total_events[EV_DIRECT], model.total_events[EV_DUPLICATE],
             model.total_events[EV_OLD_SESSION], model.total_events[EV_SESSION],
             model.total_events[EV_HOLD_DROP], model.total_events[EV_CHAN_RESET_DROP]);
    $display("%s: %s (%0d checks, %0d cycles)", test_name, verdict, checks, cycle);
    if (res_path != "") begin
      fd = $fopen(res_path, "w");
      $fdisplay(fd, "%s", verdict);
      $fdisplay(fd, "%0d checks, %0d rebuilt headers taken, %0d direct, %0d cycles", checks, fix_taken,
                direct_seen[FIX], cycle);
      $fclose(fd);
    end
    $finish;
  endtask

  `include "arb_fix_tests.svh"

  // MAIN
  initial begin
    int unsigned seed;
    model = new();
    errors = 0;
    checks = 0;
    cycle = 0;
    max_cycles = 100000;
    fix_offers = 0;
    fix_taken = 0;
    fix_wait_max = 0;
    fix_last_taken = 0;
    fix_busy_cycles = 0;
    lat_min = 3;
    lat_max = 8;
    if (!$value$plusargs("test=%s", test_name)) test_name = "arb_fix_in_order";
    if (!$value$plusargs("res=%s", res_path)) res_path = "";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = 32'h2545_F491 ^ (seed * 32'h9E37_79B9);
    if (rng_state == 0) rng_state = 1;
    for (int s = 0; s < SOURCES; s++) begin
      lane_finish[s] = 0;
      lane_stop[s] = 0;
      dec_seen[s] = 0;
      direct_seen[s] = 0;
      res_seen[s] = 0;
    end
    for (int l = 0; l < L; l++) begin
      line_hdr[l].valid = 0;
      next_tag[l] = 0;
    end
    reset_request = 0;
    reset_request_channel = 0;
    rst_n = 0;
    rst_next = 0;
    rst_prev = 0;
    clear = 0;
    clear_next = 0;
    clear_prev = 0;
    quiesce = 0;
    quiesce_next = 0;
    stat_next = 0;
    stat_channel = 0;
    rx_hdr_valid = '0;
    rx_hdr_kind = '0;
    rx_hdr_channel = '0;
    rx_hdr_session = '0;
    rx_hdr_seq = '0;
    rx_hdr_count = '0;
    rx_hdr_plen = '0;
    rx_hdr_poff = '0;
    rx_hdr_time = '0;
    rx_hdr_tag = '0;
    rx_hdr_fec = '0;
    rx_fc_valid = '0;
    rx_fc_bad = '0;
    rx_fc_tag = '0;
    msg_done_valid = '0;
    msg_done_channel = '0;
    chan_rst_valid = 0;
    chan_rst_channel = 0;
    req_chan_open = '1;
    rec_unsolicited = 1;
    sess_rd_channel = '0;
    fix_hdr_valid = 0;
    fix_hdr_kind = '0;
    fix_hdr_channel = '0;
    fix_hdr_session = '0;
    fix_hdr_seq = '0;
    fix_hdr_count = '0;
    fix_hdr_plen = '0;
    fix_hdr_time = '0;
    for (int p = 0; p < 8; p++) prof[p*HFH_PROF_W+:HFH_PROF_W] = make_prof(p);
    for (int c = 0; c < 64; c++) set_profile(c, 0);
    running = 1;
    idle(3);
    rst_next = 1;
    idle(2);
    run_test(test_name);
    drain();
    finish_test();
  end

endmodule
