module tb_arb;
  import arb_ref_pkg::*;

  /* verilator lint_off UNUSEDPARAM */
  `include "hfh_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int L = 4;

  // CLOCK, RESET, DUT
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
  arb_ref model;
  longint unsigned cycle;
  int errors;
  int checks;
  string test_name;
  string res_path;
  int unsigned rng_state;
  longint unsigned max_cycles;
  bit rst_prev;
  bit rst_next;
  bit clear_next;
  bit quiesce_next;
  bit [5:0] stat_next;
  bit busy_seen;
  bit stat_valid;
  longint unsigned stat_e;
  bit stat_pending;
  int stat_lanes;
  bit stat_resetting;
  bit clear_prev;

  hdr_t cur_hdr[L];
  fc_t cur_fc[L];
  bit cur_reset;
  int cur_reset_channel;
  bit [3:0] next_tag[L];

  typedef struct {
    longint unsigned at;
    bit bad;
    bit [3:0] tag;
  } fc_sched_t;
  fc_sched_t fc_sched[L][$];

  // Hand-written expectations, checked on top of the reference
  typedef struct {
    longint unsigned due;
    bit [1:0] action;
    longint unsigned seq;
    int skip;  // -1 when not checked
    int flags;  // -1 when not checked
  } hand_dec_t;
  hand_dec_t hand_dec[L][$];
  typedef struct {
    bit bad;
    longint unsigned first;
    longint unsigned last_end;
  } hand_chk_t;
  hand_chk_t hand_chk[L][$];

  // Message unit model: direct packets per lane until done
  typedef struct {
    bit [5:0] channel;
    longint unsigned finish;
    bit checked;
    bit bad;
    longint unsigned checked_at;
  } lane_pkt_t;
  lane_pkt_t lane_q[L][$];
  longint unsigned lane_finish[L];
  int lat_min;
  int lat_max;
  int stall_pct;
  int dec_seen;
  int chk_seen;
  int direct_seen;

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

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, msg);
  endfunction

  // PROFILES
  function automatic logic [HFH_PROF_W-1:0] make_prof(int width, int moff, int lenw, bit lenle,
                                                      bit incl);
    logic [HFH_PROF_W-1:0] p;
    p = '0;
    p[HFH_PF_SESS_OFF+:8] = 8'd0;
    p[HFH_PF_SESS_W+:4] = 4'd10;
    p[HFH_PF_SEQ_OFF+:8] = 8'd10;
    p[HFH_PF_SEQ_W+:4] = width[3:0];
    p[HFH_PF_CNT_OFF+:8] = 8'd18;
    p[HFH_PF_CNT_W+:2] = 2'd2;
    p[HFH_PF_MSG_OFF+:8] = moff[7:0];
    p[HFH_PF_LEN_W+:2] = lenw[1:0];
    p[HFH_PF_LEN_LE] = lenle;
    p[HFH_PF_LEN_INCL] = incl;
    p[HFH_PF_EOS_EN] = 1'b1;
    p[HFH_PF_EOS_VAL+:16] = 16'hFFFF;
    return p;
  endfunction

  // Profile p has sequence width p + 1 bytes when below 8, except profile 0 with 8 bytes.
  task automatic setup_profiles();
    int widths[8] = '{8, 1, 2, 3, 4, 5, 6, 7};
    for (int p = 0; p < 8; p++) begin
      prof[p*HFH_PROF_W+:HFH_PROF_W] = make_prof(widths[p], 20 + p, 1 + (p % 2), p[1], p[2]);
    end
    for (int c = 0; c < 64; c++) set_channel_profile(c, 0);
  endtask

  task automatic set_channel_profile(int c, int p);
    int widths[8] = '{8, 1, 2, 3, 4, 5, 6, 7};
    chan_prof[c*3+:3] = p[2:0];
    model.width[c] = widths[p];
    model.moff[c] = 20 + p;
    model.lenfmt[c] = {p[2], p[1], 2'(1 + (p % 2))};
  endtask

  // SCOREBOARD
  task automatic score();
    // decisions
    for (int l = 0; l < L; l++) begin
      while (model.dec_q[l].size() > 0 && model.dec_q[l][0].due < cycle) begin
        fail($sformatf("lane %0d: decision due at %0d missing", l, model.dec_q[l][0].due));
        void'(model.dec_q[l].pop_front());
      end
      if (model.dec_q[l].size() > 0 && model.dec_q[l][0].due == cycle) begin
        dec_t e;
        e = model.dec_q[l].pop_front();
        checks++;
        if (!arb_dec_valid[l]) begin
          fail($sformatf("lane %0d: no decision, expected channel %0d", l, e.channel));
        end else begin
          if (arb_dec_action[l*2+:2] !== e.action || arb_dec_channel[l*6+:6] !== e.channel ||
              arb_dec_count[l*16+:16] !== e.count[15:0] || arb_dec_plen[l*11+:11] !== e.plen[10:0] ||
              arb_dec_poff[l*3+:3] !== e.poff[2:0] || arb_dec_time[l*64+:64] !== e.time_stamp ||
              arb_dec_moff[l*8+:8] !== e.moff[7:0] || arb_dec_lenfmt[l*4+:4] !== e.lenfmt[3:0] ||
              arb_dec_seqw[l*4+:4] !== e.seqw[3:0])
            fail($sformatf(
                 "lane %0d: decision act %0d ch %0d cnt %0d, expected act %0d ch %0d cnt %0d",
                 l, arb_dec_action[l*2+:2], arb_dec_channel[l*6+:6], arb_dec_count[l*16+:16],
                 e.action, e.channel, e.count));
          else if (e.action == ACT_DIRECT && (arb_dec_seq[l*64+:64] !== e.seq ||
                   arb_dec_skip[l*16+:16] !== e.skip[15:0] || arb_dec_flags[l*3+:3] !== e.flags))
            fail($sformatf(
                 "lane %0d ch %0d: direct seq %0d skip %0d flags %b, expected seq %0d skip %0d flags %b",
                 l, e.channel, arb_dec_seq[l*64+:64], arb_dec_skip[l*16+:16],
                 arb_dec_flags[l*3+:3], e.seq, e.skip, e.flags));
        end
      end else if (arb_dec_valid[l] !== 1'b0) begin
        fail($sformatf("lane %0d: unexpected decision", l));
      end

      // hand-written decision expectations
      if (hand_dec[l].size() > 0 && hand_dec[l][0].due == cycle) begin
        hand_dec_t h;
        h = hand_dec[l].pop_front();
        checks++;
        if (!arb_dec_valid[l] || arb_dec_action[l*2+:2] !== h.action)
          fail($sformatf("lane %0d: hand check: action %0d, expected %0d", l,
                         arb_dec_action[l*2+:2], h.action));
        else if (h.action == ACT_DIRECT && (arb_dec_seq[l*64+:64] !== h.seq ||
                 (h.skip >= 0 && arb_dec_skip[l*16+:16] !== h.skip[15:0]) ||
                 (h.flags >= 0 && arb_dec_flags[l*3+:3] !== h.flags[2:0])))
          fail($sformatf("lane %0d: hand check: seq %0d skip %0d flags %b, expected %0d %0d %b",
                         l, arb_dec_seq[l*64+:64], arb_dec_skip[l*16+:16], arb_dec_flags[l*3+:3],
                         h.seq, h.skip, h.flags[2:0]));
      end

      // check results
      while (model.chk_q[l].size() > 0 && model.chk_q[l][0].due < cycle) begin
        fail($sformatf("lane %0d: check result due at %0d missing", l, model.chk_q[l][0].due));
        void'(model.chk_q[l].pop_front());
      end
      if (model.chk_q[l].size() > 0 && model.chk_q[l][0].due == cycle) begin
        chk_t e;
        e = model.chk_q[l].pop_front();
        checks++;
        if (!arb_chk_valid[l]) fail($sformatf("lane %0d: no check result", l));
        else if (arb_chk_bad[l] !== e.bad || arb_chk_channel[l*6+:6] !== e.channel ||
                 arb_chk_time[l*64+:64] !== e.time_stamp ||
                 (e.bad && (arb_chk_first[l*64+:64] !== e.first ||
                            arb_chk_end[l*64+:64] !== e.last_end)))
          fail($sformatf("lane %0d: check bad %0d ch %0d [%0d,%0d), expected bad %0d ch %0d [%0d,%0d)",
                         l, arb_chk_bad[l], arb_chk_channel[l*6+:6], arb_chk_first[l*64+:64],
                         arb_chk_end[l*64+:64], e.bad, e.channel, e.first, e.last_end));
      end else if (arb_chk_valid[l] !== 1'b0) begin
        fail($sformatf("lane %0d: unexpected check result", l));
      end
      if (arb_chk_valid[l] === 1'b1 && hand_chk[l].size() > 0) begin
        hand_chk_t h;
        h = hand_chk[l].pop_front();
        checks++;
        if (arb_chk_bad[l] !== h.bad ||
            (h.bad && (arb_chk_first[l*64+:64] !== h.first || arb_chk_end[l*64+:64] !== h.last_end)))
          fail($sformatf("lane %0d: hand check result bad %0d [%0d,%0d), expected %0d [%0d,%0d)",
                         l, arb_chk_bad[l], arb_chk_first[l*64+:64], arb_chk_end[l*64+:64], h.bad,
                         h.first, h.last_end));
      end
    end

    // counter events
    while (model.event_q.size() > 0 && model.event_q[0].due < cycle) void'(model.event_q.pop_front());
    begin
      int want[EV_N];
      int want_unmatched;
      for (int e = 0; e < EV_N; e++) want[e] = 0;
      want_unmatched = 0;
      if (model.event_q.size() > 0 && model.event_q[0].due == cycle) begin
        event_t ev;
        ev = model.event_q.pop_front();
        for (int e = 0; e < EV_N; e++) want[e] = ev.counts[e];
        want_unmatched = ev.unmatched;
      end
      for (int e = 0; e < EV_N; e++) begin
        if (arb_event[e*3+:3] !== want[e][2:0])
          fail($sformatf("event %0d: count %0d, expected %0d", e, arb_event[e*3+:3], want[e]));
      end
      for (int e = 0; e < HFH_FX_EV_N; e++) begin
        if (arb_fx_event[e*3+:3] !== ((e == HFH_FX_EV_REPLIES_UNMATCHED) ? want_unmatched[2:0] : 3'd0))
          fail($sformatf("fx event %0d: count %0d, expected %0d", e, arb_fx_event[e*3+:3],
                         (e == HFH_FX_EV_REPLIES_UNMATCHED) ? want_unmatched : 0));
      end
    end

    // channel clear
    if (model.clear_q.size() > 0 && model.clear_q[0].due == cycle) begin
      clear_t cl;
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
    for (int l = 0; l < L; l++) begin
      if (arb_chk_valid[l] === 1'b1) begin
        int n;
        chk_seen++;
        n = lane_q[l].size();
        if (n == 0 || lane_q[l][n-1].checked) fail($sformatf("lane %0d: check with no open packet", l));
        else begin
          lane_q[l][n-1].checked = 1;
          lane_q[l][n-1].bad = arb_chk_bad[l];
          lane_q[l][n-1].checked_at = cycle;
        end
      end
      if (arb_dec_valid[l] === 1'b1) begin
        dec_seen++;
        if (arb_dec_action[l*2+:2] == ACT_DIRECT) begin
          lane_pkt_t p;
          direct_seen++;
          p.channel = arb_dec_channel[l*6+:6];
          // Packets leave a lane in order, one at least every cycle, with random delay
          // and now and then a long stall.
          p.finish = cycle + lat_min + urand(lat_max - lat_min + 1) + ((urand(100) < stall_pct) ? 40 : 0);
          if (p.finish <= lane_finish[l]) p.finish = lane_finish[l] + 1;
          lane_finish[l] = p.finish;
          p.checked = 0;
          p.bad = 0;
          p.checked_at = 0;
          lane_q[l].push_back(p);
        end
      end
    end
  endtask

  task automatic lanes_done(ref bit [5:0] done_channels[$]);
    msg_done_valid = '0;
    msg_done_channel = '0;
    for (int l = 0; l < L; l++) begin
      if (lane_q[l].size() > 0 && lane_q[l][0].checked &&
          cycle >= lane_q[l][0].finish && cycle >= lane_q[l][0].checked_at + 1 + lane_q[l][0].bad) begin
        lane_pkt_t p;
        p = lane_q[l].pop_front();
        msg_done_valid[l] = 1'b1;
        msg_done_channel[l*6+:6] = p.channel;
        done_channels.push_back(p.channel);
      end
    end
  endtask

  // ONE CYCLE
  // All per-cycle work runs in this one process at the falling edge, between the edges
  // at which the DUT samples its inputs.
  bit running;

  task automatic cycle_work();
    bit [5:0] done_channels[$];
    score();
    lanes_observe();
    busy_seen = chan_rst_busy;
    rst_n = rst_next;
    clear = clear_next;
    quiesce = quiesce_next;
    stat_channel = stat_next;
    if ((!rst_n && rst_prev) || (clear && !clear_prev)) flush(cycle);
    rst_prev = rst_n;
    clear_prev = clear;
    lanes_done(done_channels);

    for (int l = 0; l < L; l++) begin
      cur_fc[l].valid = 0;
      cur_fc[l].bad = 0;
      cur_fc[l].tag = 0;
      if (fc_sched[l].size() > 0 && fc_sched[l][0].at == cycle) begin
        fc_sched_t f;
        f = fc_sched[l].pop_front();
        cur_fc[l].valid = 1;
        cur_fc[l].bad = f.bad;
        cur_fc[l].tag = f.tag;
      end
      if (fc_sched[l].size() > 0 && fc_sched[l][0].at <= cycle) fail("two frame checks of one line in a cycle");
      rx_hdr_valid[l] = cur_hdr[l].valid;
      rx_hdr_kind[l*3+:3] = cur_hdr[l].kind;
      rx_hdr_channel[l*6+:6] = cur_hdr[l].channel;
      rx_hdr_session[l*80+:80] = cur_hdr[l].session;
      rx_hdr_seq[l*64+:64] = cur_hdr[l].seq;
      rx_hdr_count[l*16+:16] = cur_hdr[l].count[15:0];
      rx_hdr_plen[l*11+:11] = cur_hdr[l].plen[10:0];
      rx_hdr_poff[l*3+:3] = cur_hdr[l].poff[2:0];
      rx_hdr_time[l*64+:64] = cur_hdr[l].time_stamp;
      rx_hdr_tag[l*4+:4] = cur_hdr[l].tag;
      rx_hdr_fec[l*32+:32] = 32'h0;
      rx_fc_valid[l] = cur_fc[l].valid;
      rx_fc_bad[l] = cur_fc[l].bad;
      rx_fc_tag[l*4+:4] = cur_fc[l].tag;
    end
    chan_rst_valid = cur_reset;
    chan_rst_channel = cur_reset_channel[5:0];
    // reference state as CHAN_STATE shows it in the next cycle
    stat_valid = model.valid[stat_next];
    stat_e = model.expect_seq[stat_next];
    stat_pending = model.pw[stat_next];
    stat_lanes = model.in_lanes[stat_next];
    stat_resetting = model.reset_active && model.reset_channel == stat_next;
    if (rst_n && !clear) begin
      model.step(cycle, cur_hdr, cur_fc, quiesce, done_channels, cur_reset, cur_reset_channel);
    end
    for (int l = 0; l < L; l++) cur_hdr[l].valid = 0;
    cur_reset = 0;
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

  // STIMULUS HELPERS
  // Header on a line in the coming cycle. fc_delay 0 sends the check with the header, a
  // negative delay leaves it to check_line.
  function automatic bit [3:0] send(int line, bit [2:0] kind, int ch, bit [79:0] session,
                                    longint unsigned seq, int unsigned count, bit bad = 0,
                                    int fc_delay = 2);
    hdr_t h;
    bit [3:0] tag;
    if (cur_hdr[line].valid) fail("two headers of one line in a cycle");
    tag = next_tag[line];
    next_tag[line]++;
    h.valid = 1;
    h.kind = kind;
    h.channel = ch[5:0];
    h.session = session;
    h.seq = seq;
    h.count = count;
    h.plen = 20 + urand(1400);
    h.poff = urand(8);
    h.time_stamp = {32'h7000_0000 + cycle[31:0], rnd()};
    h.tag = tag;
    cur_hdr[line] = h;
    if (fc_delay >= 0) begin
      fc_sched_t f;
      f.at = cycle + fc_delay;
      f.bad = bad;
      f.tag = tag;
      fc_sched[line].push_back(f);
    end
    return tag;
  endfunction

  function automatic void data(int line, int ch, bit [79:0] session, longint unsigned seq,
                               int unsigned count, bit bad = 0, int fc_delay = 2);
    void'(send(line, KIND_DATA, ch, session, seq, count, bad, fc_delay));
  endfunction

  function automatic void check_line(int line, bit [3:0] tag, bit bad, int delay = 0);
    fc_sched_t f;
    f.at = cycle + delay;
    f.bad = bad;
    f.tag = tag;
    fc_sched[line].push_back(f);
  endfunction

  function automatic void expect_dec(int line, bit [1:0] action, longint unsigned seq = 0,
                                     int skip = -1, int flags = -1);
    hand_dec_t h;
    h.due = cycle + 2;
    h.action = action;
    h.seq = seq;
    h.skip = skip;
    h.flags = flags;
    hand_dec[line].push_back(h);
  endfunction

  function automatic void expect_chk(int line, bit bad, longint unsigned first = 0,
                                     longint unsigned last_end = 0);
    hand_chk_t h;
    h.bad = bad;
    h.first = first;
    h.last_end = last_end;
    hand_chk[line].push_back(h);
  endfunction

  function automatic void channel_reset(int ch);
    cur_reset = 1;
    cur_reset_channel = ch;
  endfunction

  // Reads CHAN_STATE of a channel and compares with the reference and the given values.
  task automatic check_stat(int ch, int want_valid = -1, longint want_expect = -1);
    idle(3);
    stat_next = ch[5:0];
    tick();
    #0.5;
    checks++;
    if (stat_state[0] !== stat_valid)
      fail($sformatf("channel %0d: state valid %0d, reference %0d", ch, stat_state[0], stat_valid));
    if (stat_valid && stat_expect !== stat_e)
      fail($sformatf("channel %0d: E %0d, reference %0d", ch, stat_expect, stat_e));
    if (stat_state[2] !== stat_pending)
      fail($sformatf("channel %0d: pending %0d, reference %0d", ch, stat_state[2], stat_pending));
    if (stat_state[1] !== stat_resetting)
      fail($sformatf("channel %0d: resetting %0d, reference %0d", ch, stat_state[1], stat_resetting));
    if (stat_state[5:3] !== ((stat_lanes > 7) ? 3'd7 : 3'(stat_lanes)))
      fail($sformatf("channel %0d: packets in lanes %0d, reference %0d", ch, stat_state[5:3], stat_lanes));
    if (stat_state[7:6] !== 2'b00) fail("CHAN_STATE bits 7:6 set");
    if (want_valid >= 0 && stat_state[0] !== want_valid[0])
      fail($sformatf("channel %0d: state valid %0d, expected %0d", ch, stat_state[0], want_valid));
    if (want_expect >= 0 && stat_expect !== want_expect)
      fail($sformatf("channel %0d: E %0d, expected %0d", ch, stat_expect, want_expect));
  endtask

  // Drops everything the testbench expects after cycle t (datapath clear or reset).
  function automatic void flush(longint unsigned t);
    model.datapath_clear(t);
    for (int l = 0; l < L; l++) begin
      lane_q[l].delete();
      fc_sched[l].delete();
      hand_chk[l].delete();
      lane_finish[l] = 0;
      while (hand_dec[l].size() > 0 && hand_dec[l][$].due > t) void'(hand_dec[l].pop_back());
    end
  endfunction

  task automatic drain();
    int n;
    n = 0;
    while (n < 2000) begin
      bit busy;
      busy = 0;
      for (int l = 0; l < L; l++) if (lane_q[l].size() > 0 || fc_sched[l].size() > 0) busy = 1;
      if (!busy) break;
      tick();
      n++;
    end
    idle(6);
  endtask

  task automatic finish_test();
    int fd;
    string verdict;
    for (int l = 0; l < L; l++) begin
      if (lane_q[l].size() != 0) fail($sformatf("lane %0d: %0d packets never done", l, lane_q[l].size()));
      if (hand_dec[l].size() != 0) fail($sformatf("lane %0d: hand decision checks left", l));
      if (hand_chk[l].size() != 0) fail($sformatf("lane %0d: hand check results left", l));
    end
    if (checks == 0) fail("nothing was checked");
    verdict = (errors == 0) ? "PASS" : $sformatf("FAIL %0d errors", errors);
    $display("events: direct %0d duplicate %0d old session %0d session %0d hold drop %0d heartbeat %0d eos %0d reset drop %0d",
             model.total_events[EV_DIRECT], model.total_events[EV_DUPLICATE],
             model.total_events[EV_OLD_SESSION], model.total_events[EV_SESSION],
             model.total_events[EV_HOLD_DROP], model.total_events[EV_HEARTBEAT],
             model.total_events[EV_EOS], model.total_events[EV_CHAN_RESET_DROP]);
    $display("%s: %s (%0d checks, %0d decisions, %0d direct, %0d check results, %0d cycles)",
             test_name, verdict, checks, dec_seen, direct_seen, chk_seen, cycle);
    if (res_path != "") begin
      fd = $fopen(res_path, "w");
      $fdisplay(fd, "%s", verdict);
      $fdisplay(fd, "%0d checks, %0d decisions, %0d direct, %0d check results, %0d cycles", checks,
                dec_seen, direct_seen, chk_seen, cycle);
      $fclose(fd);
    end
    $finish;
  endtask

  `include "arb_tests.svh"

  // MAIN
  initial begin
    int unsigned seed;
    model = new();
    errors = 0;
    checks = 0;
    cycle = 0;
    dec_seen = 0;
    chk_seen = 0;
    direct_seen = 0;
    lat_min = 3;
    lat_max = 8;
    stall_pct = 0;
    max_cycles = 200000;
    if (!$value$plusargs("test=%s", test_name)) test_name = "arb_decide";
    if (!$value$plusargs("res=%s", res_path)) res_path = "";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = 32'h9E37_79B9 ^ (seed * 32'h85EB_CA6B);
    if (rng_state == 0) rng_state = 1;
    for (int l = 0; l < L; l++) begin
      cur_hdr[l].valid = 0;
      next_tag[l] = 0;
      lane_finish[l] = 0;
    end
    cur_reset = 0;
    cur_reset_channel = 0;
    rst_n = 0;
    rst_next = 0;
    rst_prev = 0;
    clear = 0;
    clear_next = 0;
    clear_prev = 0;
    quiesce = 0;
    quiesce_next = 0;
    stat_next = 0;
    rx_hdr_valid = '0;
    rx_fc_valid = '0;
    msg_done_valid = '0;
    msg_done_channel = '0;
    chan_rst_valid = 0;
    chan_rst_channel = 0;
    stat_channel = 0;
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
    rx_fc_bad = '0;
    rx_fc_tag = '0;
    req_chan_open = '1;
    rec_unsolicited = 0;
    fix_hdr_valid = 0;
    fix_hdr_kind = '0;
    fix_hdr_channel = '0;
    fix_hdr_session = '0;
    fix_hdr_seq = '0;
    fix_hdr_count = '0;
    fix_hdr_plen = '0;
    fix_hdr_time = '0;
    sess_rd_channel = '0;
    setup_profiles();
    running = 1;
    idle(3);
    rst_next = 1;
    idle(2);
    run_test(test_name);
    drain();
    finish_test();
  end

endmodule
