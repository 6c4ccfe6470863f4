module tb_arb;
  import arb_ref_pkg::*;

  /* verilator lint_off UNUSEDPARAM */
  `include "hfh_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int L = 4;
  localparam int S = 5;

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

  wire [L*10-1:0] arb_dec_handle;
  wire [L*10-1:0] arb_dec_winner;
  wire [9:0] fix_dec_winner;
  logic [S-1:0] hold_hdl_valid;
  logic [S*10-1:0] hold_hdl_handle;
  wire [S-1:0] arb_res_valid;
  wire [S-1:0] arb_res_bad;
  wire [S*10-1:0] arb_res_handle;
  logic hold_cand_valid;
  wire hold_cand_ready;
  logic hold_cand_release;
  logic [5:0] hold_cand_channel;
  logic [9:0] hold_cand_handle;
  logic [63:0] hold_cand_seq;
  logic [15:0] hold_cand_count;
  logic [15:0] hold_cand_index;
  logic hold_cand_good;
  logic hold_cand_start;
  logic hold_cand_recovered;
  wire arb_grant_valid;
  wire [1:0] arb_grant_action;
  wire [9:0] arb_grant_handle;
  wire [63:0] arb_grant_seq;
  wire [15:0] arb_grant_skip;
  wire [2:0] arb_grant_flags;
  wire [9:0] arb_grant_winner;
  logic [5:0] hold_exp_channel;
  wire [63:0] arb_exp_value;
  wire [63:0] arb_wake;
  logic [5:0] msg_admit_valid;
  logic [5:0] msg_admit_divert;
  logic [6*16-1:0] msg_admit_index;
  logic [6*6-1:0] msg_admit_channel;
  logic [5:0] msg_admit_follow;
  logic [63:0] hold_chan_busy;
  logic hold_shadow_lost_valid;
  logic [9:0] hold_shadow_lost_handle;
  logic [5:0] hold_shadow_lost_channel;
  wire [L-1:0] arb_dec_epoch;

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
      .fix_chk_time(fix_chk_time),
      .arb_dec_handle(arb_dec_handle),
      .arb_dec_winner(arb_dec_winner),
      .fix_dec_winner(fix_dec_winner),
      .hold_hdl_valid(hold_hdl_valid),
      .hold_hdl_handle(hold_hdl_handle),
      .arb_res_valid(arb_res_valid),
      .arb_res_bad(arb_res_bad),
      .arb_res_handle(arb_res_handle),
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
      .msg_admit_valid(msg_admit_valid),
      .msg_admit_divert(msg_admit_divert),
      .msg_admit_index(msg_admit_index),
      .msg_admit_channel(msg_admit_channel),
      .msg_admit_follow(msg_admit_follow),
      .arb_dec_epoch(arb_dec_epoch),
      .hold_chan_busy(hold_chan_busy),
      .hold_shadow_lost_valid(hold_shadow_lost_valid),
      .hold_shadow_lost_handle(hold_shadow_lost_handle),
      .hold_shadow_lost_channel(hold_shadow_lost_channel)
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
    int epoch;  // -1 when not checked
  } hand_dec_t;
  hand_dec_t hand_dec[S][$];
  typedef struct {
    bit bad;
    longint unsigned first;
    longint unsigned last_end;
  } hand_chk_t;
  hand_chk_t hand_chk[L][$];
  hand_dec_t hand_grant[$];
  typedef struct {
    bit bad;
    int source;
  } hand_res_t;
  hand_res_t hand_res[$];

  // Rebuilt headers and hold candidates offered to slot 0
  typedef struct {
    hdr_t hdr;
    longint unsigned offered;
  } fix_offer_t;
  fix_offer_t fix_q[$];
  cand_t cand_q[$];
  cand_t cand_inflight[$];  // taken, waiting for the grant
  bit cand_auto;  // the hold side offers kept packets by itself
  longint unsigned cand_idle_until;
  int fix_taken;
  int contended_fix;  // free cycles both waited in, by winner
  int contended_cand;
  longint unsigned fix_last_taken;
  int cand_taken;

  // E read port
  bit [5:0] exp_channel_next;
  bit exp_random;
  longint unsigned exp_want;
  bit exp_armed;
  int exp_reads;

  int wakes_seen;

  // Lost shadow reports, one a cycle in order
  typedef struct {
    longint unsigned at;
    bit [9:0] handle;
    bit [5:0] channel;  // the kept packet's channel, as hold reports it
  } lost_t;
  lost_t lost_q[$];
  int lost_pct;  // shadows the hold side gives up, in percent
  int lost_sent;
  int unsigned lost_rng;  // own generator, so the stimulus of a seed does not move

  // Session read port, on the channel of the E read
  bit session_random;
  bit session_armed;
  bit [79:0] session_want;
  int session_reads;

  // Message unit model: direct packets per lane until done
  typedef struct {
    bit [5:0] channel;
    bit [9:0] handle;
    int unsigned count;
    int unsigned skip;  // index of the first message the lane delivers
    longint unsigned finish;
    longint unsigned admit_at;
    bit admitted;
    longint unsigned admit_cycle;  // cycle of its admission report
    bit checked;
    bit bad;
    longint unsigned checked_at;
    bit epoch;
    bit [63:0] later[2];  // channels of the other decisions loaded after it, by epoch
  } lane_pkt_t;
  lane_pkt_t lane_q[LANES][$];
  longint unsigned lane_finish[LANES];
  bit lane_stop[LANES];
  typedef struct {
    bit [5:0] channel;
    int unsigned index;
  } divert_t;
  divert_t divert_plan[LANES][$];
  admit_t cur_admit[LANES];
  admit_t next_admit[LANES];  // planned a cycle ahead, because stage 1 sees a report at once
  bit mark_valid[L][64];  // the lane diverted a packet of the channel
  bit mark_epoch[L][64];
  int followed;
  int lat_min;
  int lat_max;
  int divert_pct;
  int admit_wait;  // longest extra delay of an admission report
  int stall_pct;
  int dec_seen;
  int chk_seen;
  int direct_seen;
  int res_seen;
  int grant_seen;
  int duplicates_seen;  // DUPLICATE as the arbiter counted it
  int diverted;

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
    if (errors <= 30) $display("ERROR cycle %0d: %s", cycle, msg);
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
  function automatic string act_name(bit [1:0] a);
    case (a)
      ACT_DISCARD: return "DISCARD";
      ACT_DIRECT: return "DIRECT";
      ACT_HOLD: return "HOLD";
      default: return "SHADOW";
    endcase
  endfunction

  task automatic score_decision(int g, bit v, bit [1:0] action, bit [5:0] channel, bit [63:0] seq,
                                bit [15:0] skip, bit [15:0] count, bit [10:0] plen, bit [2:0] poff,
                                bit [7:0] moff, bit [3:0] lenfmt, bit [3:0] seqw, bit [63:0] stamp,
                                bit [2:0] flags, bit [9:0] handle, bit [9:0] winner,
                                bit epoch);
    while (model.dec_q[g].size() > 0 && model.dec_q[g][0].due < cycle) begin
      fail($sformatf("source %0d: decision due at %0d missing", g, model.dec_q[g][0].due));
      void'(model.dec_q[g].pop_front());
    end
    if (model.dec_q[g].size() > 0 && model.dec_q[g][0].due == cycle) begin
      dec_t e;
      e = model.dec_q[g].pop_front();
      checks++;
      if (!v) begin
        fail($sformatf("source %0d: no decision, expected %s ch %0d seq %0d", g, act_name(e.action),
                       e.channel, e.seq));
      end else if (action !== e.action || channel !== e.channel || count !== e.count[15:0] ||
                   plen !== e.plen[10:0] || poff !== e.poff[2:0] || stamp !== e.time_stamp ||
                   moff !== e.moff[7:0] || lenfmt !== e.lenfmt[3:0] || seqw !== e.seqw[3:0]) begin
        fail($sformatf("source %0d: decision %s ch %0d seq %0d cnt %0d, expected %s ch %0d seq %0d cnt %0d",
                       g, act_name(action), channel, seq, count, act_name(e.action), e.channel,
                       e.seq, e.count));
      end else if (e.action != ACT_DISCARD &&
                   (seq !== e.seq || skip !== e.skip[15:0] || flags !== e.flags)) begin
        fail($sformatf("source %0d ch %0d: %s seq %0d skip %0d flags %b, expected seq %0d skip %0d flags %b",
                       g, e.channel, act_name(e.action), seq, skip, flags, e.seq, e.skip, e.flags));
      end else if (e.action != ACT_DISCARD && (handle !== e.handle ||
                   hold_hdl_valid[g] !== 1'b1 || handle !== hold_hdl_handle[g*10+:10])) begin
        fail($sformatf("source %0d ch %0d: %s handle %0d, expected %0d (ready %b %0d)", g, e.channel,
                       act_name(e.action), handle, e.handle, hold_hdl_valid[g],
                       hold_hdl_handle[g*10+:10]));
      end else if (e.action == ACT_SHADOW && winner !== e.winner) begin
        fail($sformatf("source %0d ch %0d: SHADOW winner %0d, expected %0d", g, e.channel, winner,
                       e.winner));
      end else if (g < L && epoch !== e.epoch) begin
        fail($sformatf("source %0d ch %0d: %s epoch %b, expected %b", g, e.channel,
                       act_name(e.action), epoch, e.epoch));
      end
    end else if (v !== 1'b0) begin
      fail($sformatf("source %0d: unexpected decision %s ch %0d seq %0d", g, act_name(action),
                     channel, seq));
    end

    // hand-written decision expectations; a rebuilt one is matched to the next fix decision
    if (hand_dec[g].size() > 0 && (g == FIX ? v === 1'b1 : hand_dec[g][0].due == cycle)) begin
      hand_dec_t h;
      h = hand_dec[g].pop_front();
      checks++;
      if (v !== 1'b1 || action !== h.action)
        fail($sformatf("source %0d: hand check: %s, expected %s", g, act_name(action),
                       act_name(h.action)));
      else if (h.action != ACT_DISCARD && (seq !== h.seq ||
               (h.skip >= 0 && skip !== h.skip[15:0]) || (h.flags >= 0 && flags !== h.flags[2:0])))
        fail($sformatf("source %0d: hand check: seq %0d skip %0d flags %b, expected %0d %0d %b", g,
                       seq, skip, flags, h.seq, h.skip, h.flags[2:0]));
      else if (h.epoch >= 0 && epoch !== h.epoch[0])
        fail($sformatf("source %0d: hand check: epoch %b, expected %0d", g, epoch, h.epoch));
    end
  endtask

  task automatic score_check(int g, bit v, bit bad, bit [5:0] channel, bit [63:0] first,
                             bit [63:0] last_end, bit [63:0] stamp);
    while (model.chk_q[g].size() > 0 && model.chk_q[g][0].due < cycle) begin
      fail($sformatf("source %0d: check result due at %0d missing", g, model.chk_q[g][0].due));
      void'(model.chk_q[g].pop_front());
    end
    if (model.chk_q[g].size() > 0 && model.chk_q[g][0].due == cycle) begin
      chk_t e;
      e = model.chk_q[g].pop_front();
      checks++;
      if (v !== 1'b1) fail($sformatf("source %0d: no check result", g));
      else if (bad !== e.bad || channel !== e.channel || stamp !== e.time_stamp ||
               (e.bad && (first !== e.first || last_end !== e.last_end)))
        fail($sformatf("source %0d: check bad %0d ch %0d [%0d,%0d), expected bad %0d ch %0d [%0d,%0d)",
                       g, bad, channel, first, last_end, e.bad, e.channel, e.first, e.last_end));
    end else if (v !== 1'b0) begin
      fail($sformatf("source %0d: unexpected check result", g));
    end
    if (g < L && v === 1'b1 && hand_chk[g].size() > 0) begin
      hand_chk_t h;
      h = hand_chk[g].pop_front();
      checks++;
      if (bad !== h.bad || (h.bad && (first !== h.first || last_end !== h.last_end)))
        fail($sformatf("lane %0d: hand check result bad %0d [%0d,%0d), expected %0d [%0d,%0d)", g,
                       bad, first, last_end, h.bad, h.first, h.last_end));
    end
  endtask

  task automatic score_results();
    for (int g = 0; g < S; g++) begin
      while (model.res_q[g].size() > 0 && model.res_q[g][0].due < cycle) begin
        fail($sformatf("source %0d: arb_res due at %0d (handle %0d) missing", g,
                       model.res_q[g][0].due, model.res_q[g][0].handle));
        void'(model.res_q[g].pop_front());
      end
      if (model.res_q[g].size() > 0 && model.res_q[g][0].due == cycle) begin
        res_t e;
        e = model.res_q[g].pop_front();
        checks++;
        if (arb_res_valid[g] !== 1'b1)
          fail($sformatf("source %0d: no arb_res, expected handle %0d bad %0d", g, e.handle, e.bad));
        else if (arb_res_bad[g] !== e.bad || arb_res_handle[g*10+:10] !== e.handle)
          fail($sformatf("source %0d: arb_res handle %0d bad %0d, expected %0d %0d", g,
                         arb_res_handle[g*10+:10], arb_res_bad[g], e.handle, e.bad));
      end else if (arb_res_valid[g] !== 1'b0) begin
        fail($sformatf("source %0d: unexpected arb_res handle %0d", g, arb_res_handle[g*10+:10]));
      end
      if (arb_res_valid[g] === 1'b1) begin
        res_seen++;
        foreach (hand_res[i]) begin
          if (hand_res[i].source == g) begin
            checks++;
            if (arb_res_bad[g] !== hand_res[i].bad)
              fail($sformatf("source %0d: hand arb_res bad %0d, expected %0d", g, arb_res_bad[g],
                             hand_res[i].bad));
            hand_res.delete(i);
            break;
          end
        end
      end
    end
  endtask

  task automatic score_grant();
    while (model.grant_q.size() > 0 && model.grant_q[0].due < cycle) begin
      fail($sformatf("grant due at %0d missing", model.grant_q[0].due));
      void'(model.grant_q.pop_front());
    end
    if (model.grant_q.size() > 0 && model.grant_q[0].due == cycle) begin
      grant_t e;
      e = model.grant_q.pop_front();
      checks++;
      if (arb_grant_valid !== 1'b1) begin
        fail($sformatf("no grant, expected %s", act_name(e.action)));
      end else if (arb_grant_action !== e.action || (!e.is_release && arb_grant_handle !== e.handle)) begin
        fail($sformatf("grant %s handle %0d, expected %s handle %0d%s", act_name(arb_grant_action),
                       arb_grant_handle, act_name(e.action), e.handle, e.is_release ? " (release)" : ""));
      end else if (e.action == ACT_DIRECT && !e.is_release &&
                   (arb_grant_seq !== e.seq || arb_grant_skip !== e.skip[15:0] ||
                    arb_grant_flags !== e.flags)) begin
        fail($sformatf("grant DIRECT seq %0d skip %0d flags %b, expected %0d %0d %b", arb_grant_seq,
                       arb_grant_skip, arb_grant_flags, e.seq, e.skip, e.flags));
      end else if (e.action == ACT_SHADOW && arb_grant_winner !== e.winner) begin
        fail($sformatf("grant SHADOW winner %0d, expected %0d", arb_grant_winner, e.winner));
      end
    end else if (arb_grant_valid !== 1'b0) begin
      fail($sformatf("unexpected grant %s", act_name(arb_grant_action)));
    end
    if (arb_grant_valid === 1'b1) begin
      grant_seen++;
      if (hand_grant.size() > 0) begin
        hand_dec_t h;
        h = hand_grant.pop_front();
        checks++;
        if (arb_grant_action !== h.action)
          fail($sformatf("hand grant: %s, expected %s", act_name(arb_grant_action), act_name(h.action)));
        else if (h.action == ACT_DIRECT && h.flags != -2 && (arb_grant_seq !== h.seq ||
                 (h.skip >= 0 && arb_grant_skip !== h.skip[15:0]) ||
                 (h.flags >= 0 && arb_grant_flags !== h.flags[2:0])))
          fail($sformatf("hand grant: seq %0d skip %0d flags %b, expected %0d %0d %b", arb_grant_seq,
                         arb_grant_skip, arb_grant_flags, h.seq, h.skip, h.flags[2:0]));
      end
    end
  endtask

  // arb_wake in cycle w + 1 names the channels whose E, pending winner or lane count was
  // written at the end of cycle w.
  task automatic score_wake();
    bit [63:0] want;
    want = '0;
    while (model.wake_q.size() > 0 && model.wake_q[0].due <= cycle) begin
      wake_t w;
      w = model.wake_q.pop_front();
      if (w.due == cycle) want[w.channel] = 1'b1;
    end
    if (want != '0 || arb_wake !== '0) begin
      checks++;
      wakes_seen++;
      if (arb_wake !== want) fail($sformatf("arb_wake %h, expected %h", arb_wake, want));
    end
  endtask

  // One line per cycle of what the arbiter sent and took, with +trace.
  bit trace;

  task automatic trace_cycle();
    string line;
    line = "";
    for (int l = 0; l < L; l++) begin
      if (arb_dec_valid[l] === 1'b1)
        line = {line, $sformatf(" dec%0d %s ch%0d s%0d k%0d f%b h%0d e%b", l, act_name(arb_dec_action[l*2+:2]),
                                arb_dec_channel[l*6+:6], arb_dec_seq[l*64+:64], arb_dec_skip[l*16+:16],
                                arb_dec_flags[l*3+:3], arb_dec_handle[l*10+:10], arb_dec_epoch[l])};
      if (arb_chk_valid[l] === 1'b1) line = {line, $sformatf(" chk%0d bad%0d", l, arb_chk_bad[l])};
    end
    if (fix_dec_valid === 1'b1)
      line = {line, $sformatf(" fixdec %s ch%0d s%0d h%0d", act_name(fix_dec_action), fix_dec_channel,
                              fix_dec_seq, fix_dec_handle)};
    for (int g = 0; g < S; g++)
      if (arb_res_valid[g] === 1'b1)
        line = {line, $sformatf(" res%0d h%0d bad%0d", g, arb_res_handle[g*10+:10], arb_res_bad[g])};
    if (arb_grant_valid === 1'b1)
      line = {line, $sformatf(" grant %s h%0d s%0d k%0d f%b", act_name(arb_grant_action), arb_grant_handle,
                              arb_grant_seq, arb_grant_skip, arb_grant_flags)};
    if (arb_wake !== '0) line = {line, $sformatf(" wake %h", arb_wake)};
    if (msg_done_valid !== '0) line = {line, $sformatf(" done %b", msg_done_valid)};
    if (msg_admit_valid !== '0)
      line = {line, $sformatf(" admit %b div %b fol %b", msg_admit_valid, msg_admit_divert, msg_admit_follow)};
    if (chan_rst_valid === 1'b1) line = {line, $sformatf(" rst ch%0d busy%0d", chan_rst_channel, chan_rst_busy)};
    if (arb_chan_clear_valid === 1'b1) line = {line, $sformatf(" clear ch%0d", arb_chan_clear_channel)};
    if (hold_cand_valid === 1'b1 && hold_cand_ready === 1'b1)
      line = {line, $sformatf(" cand ch%0d rel%0d s%0d", hold_cand_channel, hold_cand_release, hold_cand_seq)};
    for (int l = 0; l < L; l++)
      if (rx_hdr_valid[l] === 1'b1)
        line = {line, $sformatf(" hdr%0d k%0d ch%0d ses%0h s%0d c%0d t%0d", l, rx_hdr_kind[l*3+:3],
                                rx_hdr_channel[l*6+:6], rx_hdr_session[l*80+:16], rx_hdr_seq[l*64+:64],
                                rx_hdr_count[l*16+:16], rx_hdr_tag[l*4+:4])};
    for (int l = 0; l < L; l++)
      if (rx_fc_valid[l] === 1'b1)
        line = {line, $sformatf(" fc%0d bad%0d t%0d", l, rx_fc_bad[l], rx_fc_tag[l*4+:4])};
    if (line != "") $display("%0d:%s", cycle, line);
  endtask

  task automatic score();
    if (trace) trace_cycle();
    for (int l = 0; l < L; l++) begin
      score_decision(l, arb_dec_valid[l], arb_dec_action[l*2+:2], arb_dec_channel[l*6+:6],
                     arb_dec_seq[l*64+:64], arb_dec_skip[l*16+:16], arb_dec_count[l*16+:16],
                     arb_dec_plen[l*11+:11], arb_dec_poff[l*3+:3], arb_dec_moff[l*8+:8],
                     arb_dec_lenfmt[l*4+:4], arb_dec_seqw[l*4+:4], arb_dec_time[l*64+:64],
                     arb_dec_flags[l*3+:3], arb_dec_handle[l*10+:10], arb_dec_winner[l*10+:10],
                     arb_dec_epoch[l]);
      score_check(l, arb_chk_valid[l], arb_chk_bad[l], arb_chk_channel[l*6+:6],
                  arb_chk_first[l*64+:64], arb_chk_end[l*64+:64], arb_chk_time[l*64+:64]);
    end
    score_decision(FIX, fix_dec_valid, fix_dec_action, fix_dec_channel, fix_dec_seq, fix_dec_skip,
                   fix_dec_count, fix_dec_plen, fix_dec_poff, fix_dec_moff, fix_dec_lenfmt,
                   fix_dec_seqw, fix_dec_time, fix_dec_flags, fix_dec_handle, fix_dec_winner, 1'b0);
    score_check(FIX, fix_chk_valid, fix_chk_bad, fix_chk_channel, fix_chk_first, fix_chk_end,
                fix_chk_time);
    score_results();
    score_grant();
    score_wake();
    if (!$isunknown(arb_event[EV_DUPLICATE*3+:3])) duplicates_seen += int'(arb_event[EV_DUPLICATE*3+:3]);

    // E read: the value before the writes of the cycle the channel was given
    if (exp_armed) begin
      checks++;
      exp_reads++;
      if (arb_exp_value !== exp_want)
        fail($sformatf("arb_exp_value %0d of channel %0d, expected %0d", arb_exp_value,
                       hold_exp_channel, exp_want));
    end
    if (session_armed) begin
      checks++;
      session_reads++;
      if (sess_rd_session !== session_want)
        fail($sformatf("sess_rd_session %h of channel %0d, expected %h", sess_rd_session,
                       sess_rd_channel, session_want));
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
  function automatic void lane_push(int l, bit [5:0] channel, bit [9:0] handle, int unsigned count,
                                    int unsigned skip, bit checked, bit epoch = 0);
    lane_pkt_t p;
    direct_seen++;
    p.channel = channel;
    p.handle = handle;
    p.count = count;
    p.skip = skip;
    // Packets leave a lane in order, one at least every cycle, with random delay and now and
    // then a long stall.
    p.finish = cycle + lat_min + urand(lat_max - lat_min + 1) + ((urand(100) < stall_pct) ? 40 : 0);
    if (p.finish <= lane_finish[l]) p.finish = lane_finish[l] + 1;
    lane_finish[l] = p.finish;
    p.admit_at = cycle + 1 + urand(admit_wait + 1);
    p.admitted = 0;
    p.admit_cycle = 0;
    p.checked = checked;
    p.bad = 0;
    p.checked_at = cycle;
    p.epoch = epoch;
    p.later = '{default: '0};
    lane_q[l].push_back(p);
  endfunction

  // A line lane drops its mark of a channel when it loads any decision of the channel with
  // the other epoch. A decision behind a packet not yet admitted waits for that packet.
  function automatic void lane_other(int l, bit [5:0] channel, bit epoch);
    if (lane_q[l].size() > 0 && !lane_q[l][$].admitted) lane_q[l][$].later[epoch][channel] = 1;
    else if (mark_epoch[l][channel] != epoch) mark_valid[l][channel] = 0;
  endfunction

  function automatic void lane_checked(int l, bit bad);
    int n;
    chk_seen++;
    n = -1;
    foreach (lane_q[l][i]) if (!lane_q[l][i].checked) n = i;
    if (n < 0) fail($sformatf("lane %0d: check result with no open packet", l));
    else begin
      lane_q[l][n].checked = 1;
      lane_q[l][n].bad = bad;
      lane_q[l][n].checked_at = cycle;
    end
  endfunction

  task automatic lanes_observe();
    for (int l = 0; l < L; l++) begin
      if (arb_chk_valid[l] === 1'b1) lane_checked(l, arb_chk_bad[l]);
      if (arb_dec_valid[l] === 1'b1) begin
        dec_seen++;
        if (arb_dec_action[l*2+:2] == ACT_DIRECT)
          lane_push(l, arb_dec_channel[l*6+:6], arb_dec_handle[l*10+:10], arb_dec_count[l*16+:16],
                    arb_dec_skip[l*16+:16], 0, arb_dec_epoch[l]);
        else lane_other(l, arb_dec_channel[l*6+:6], arb_dec_epoch[l]);
      end
    end
    if (arb_chan_clear_valid === 1'b1)
      for (int l = 0; l < L; l++) mark_valid[l][arb_chan_clear_channel] = 0;
    if (fix_chk_valid === 1'b1) lane_checked(FIX, fix_chk_bad);
    if (fix_dec_valid === 1'b1) begin
      dec_seen++;
      if (fix_dec_action == ACT_DIRECT)
        lane_push(FIX, fix_dec_channel, fix_dec_handle, fix_dec_count, fix_dec_skip, 0);
    end

    // A released packet joins the hold lane at its grant.
    if (arb_grant_valid === 1'b1) begin
      if (cand_inflight.size() == 0) fail("grant with no candidate taken");
      else begin
        cand_t k;
        k = cand_inflight.pop_front();
        if (arb_grant_action == ACT_DIRECT && !k.is_release)
          lane_push(HOLD_LANE, k.channel, k.handle, k.index + k.count, arb_grant_skip, k.good);
        // Hold asks again only after the channel changes. A release asked every other cycle
        // would keep the channel in stage 0 or 1 and hold its diversion back for good.
        if (arb_grant_action == ACT_HOLD && k.is_release) begin
          release_at[k.channel] = cycle + 20;
          release_held[k.channel] = cycle + 20;
        end
      end
    end

    // The hold lane takes the check result of a packet released with its check open from
    // arb_res, as hfh_hold forwards it.
    for (int g = 0; g < S; g++) begin
      if (arb_res_valid[g] === 1'b1) begin
        foreach (lane_q[HOLD_LANE][i]) begin
          if (!lane_q[HOLD_LANE][i].checked && lane_q[HOLD_LANE][i].handle == arb_res_handle[g*10+:10]) begin
            lane_q[HOLD_LANE][i].checked = 1;
            lane_q[HOLD_LANE][i].bad = arb_res_bad[g];
            lane_q[HOLD_LANE][i].checked_at = cycle;
          end
        end
      end
    end
  endtask


  // A line lane diverts the rest of a packet when its buffer fills, and then every later
  // packet of the channel with the same epoch whole. Lanes 4 and 5 wait instead.
  task automatic lanes_admit();
    cur_admit = next_admit;
    msg_admit_valid = '0;
    msg_admit_divert = '0;
    msg_admit_follow = '0;
    msg_admit_index = '0;
    msg_admit_channel = '0;
    for (int l = 0; l < LANES; l++) begin
      msg_admit_valid[l] = cur_admit[l].valid;
      msg_admit_divert[l] = cur_admit[l].divert;
      msg_admit_follow[l] = cur_admit[l].follow;
      msg_admit_index[l*16+:16] = 16'(cur_admit[l].index);
      msg_admit_channel[l*6+:6] = cur_admit[l].channel;
    end
    lanes_plan(cycle + 1);
  endtask

  // Hold keeps a packet of the channel beyond E.
  function automatic bit range_open(bit [5:0] ch);
    foreach (model.kept[i])
      if (model.kept[i].channel == ch && !model.kept[i].shadow && !model.kept[i].new_session &&
          !model.kept[i].lost && model.is_before(ch, model.expect_seq[ch], model.kept[i].first))
        return 1;
    return 0;
  endfunction

  // A line lane diverts the rest of a packet when its buffer fills, and then every later
  // packet of the channel with the same epoch whole. Lanes 4 and 5 wait instead.
  function automatic void lanes_plan(longint unsigned at);
    for (int l = 0; l < LANES; l++) begin
      next_admit[l].valid = 0;
      next_admit[l].divert = 0;
      next_admit[l].follow = 0;
      next_admit[l].index = 0;
      next_admit[l].channel = 0;
      foreach (lane_q[l][i]) begin
        if (!lane_q[l][i].admitted) begin
          if (lane_q[l][i].admit_at <= at) begin
            lane_pkt_t p;
            p = lane_q[l][i];
            lane_q[l][i].admitted = 1;
            lane_q[l][i].admit_cycle = at;
            next_admit[l].valid = 1;
            next_admit[l].index = p.count;
            next_admit[l].channel = p.channel;
            if (l < L && mark_valid[l][p.channel] && mark_epoch[l][p.channel] == p.epoch) begin
              next_admit[l].divert = 1;
              next_admit[l].follow = 1;
              next_admit[l].index = p.skip;
              followed++;
            end else begin
              if (l < L) mark_valid[l][p.channel] = 0;
              if (divert_plan[l].size() > 0 && divert_plan[l][0].channel == p.channel) begin
                divert_t d;
                d = divert_plan[l].pop_front();
                next_admit[l].divert = 1;
                next_admit[l].index = d.index;
                diverted++;
              end else if (l < L && p.count > p.skip && (urand(100) < divert_pct ||
                           divert_pct > 0 && range_open(p.channel))) begin
                // A full lane buffer at a random message the lane was to deliver. Packets of a
                // channel with a range open are diverted more often, so releases meet them.
                next_admit[l].divert = 1;
                next_admit[l].index = p.skip + urand(p.count - p.skip);
                diverted++;
              end
              if (l < L && next_admit[l].divert) begin
                mark_valid[l][p.channel] = 1;
                mark_epoch[l][p.channel] = p.epoch;
              end
            end
            if (l < L)
              for (int c = 0; c < 64; c++)
                if (p.later[!mark_epoch[l][c]][c]) mark_valid[l][c] = 0;
          end
          break;
        end
      end
    end
  endfunction

  task automatic lanes_done(ref bit [5:0] done_channels[$]);
    msg_done_valid = '0;
    msg_done_channel = '0;
    for (int l = 0; l < LANES; l++) begin
      if (lane_q[l].size() > 0 && lane_q[l][0].checked && lane_q[l][0].admitted &&
          lane_q[l][0].admit_cycle < cycle && !lane_stop[l] &&
          cycle >= lane_q[l][0].finish && cycle >= lane_q[l][0].checked_at + 1 + lane_q[l][0].bad) begin
        lane_pkt_t p;
        p = lane_q[l].pop_front();
        msg_done_valid[l] = 1'b1;
        msg_done_channel[l*6+:6] = p.channel;
        done_channels.push_back(p.channel);
      end
    end
  endtask

  // HOLD SIDE
  // Offers each channel's lowest kept packet, or asks for a release of the range before it
  // once its check has passed, channels in round-robin order. A drained switch starts with
  // the lowest packet of the new session.
  int cand_next_channel;
  int release_wait;  // longest wait before a range is released, 0 for at once
  longint unsigned range_start_seen[64];
  longint unsigned range_end_seen[64];
  longint unsigned release_at[64];
  longint unsigned release_held[64];  // no release before this, after one answered HOLD

  function automatic bit hold_offer_channel(int ch, int low_old, int low_new);
    cand_t c;
    kept_t k;
    if (low_old < 0 && low_new >= 0 && model.draining[ch]) begin
      k = model.kept[low_new];
      if (k.check != 1 || k.retry > cycle) return 0;
      offer(ch, k.handle, k.first, k.count, k.index, 1, k.recovered, 1);
      return 1;
    end
    if (low_old < 0) return 0;
    k = model.kept[low_old];
    if (k.retry > cycle) return 0;
    c.valid = 1;
    c.channel = k.channel;
    c.handle = k.handle;
    c.count = k.count;
    c.index = k.index;
    c.good = k.check == 1;
    c.start = 0;
    c.recovered = k.recovered;
    c.seq = k.first;
    c.is_release = 0;
    if (model.valid[ch] && model.is_before(ch, model.expect_seq[ch], k.first)) begin
      // a range lies before it, released after a random wait as the skew window would
      if (!c.good) return 0;
      if (release_wait > 0) begin
        if (range_start_seen[ch] != model.expect_seq[ch] || range_end_seen[ch] != k.first) begin
          range_start_seen[ch] = model.expect_seq[ch];
          range_end_seen[ch] = k.first;
          release_at[ch] = cycle + urand(release_wait + 1);
        end
      end
      // A diversion of the channel in flight cuts the wait short, so releases meet it, but
      // not the pause after a release answered HOLD.
      if (cycle < release_at[ch] && !(model.divert_seen(ch) && cycle >= release_held[ch])) return 0;
      c.is_release = 1;
      c.handle = 0;
      c.count = 0;
      c.index = 0;
    end
    cand_q.push_back(c);
    return 1;
  endfunction

  // The hold side finds no free page for some line shadows while their data arrives, so it
  // gives them up before their own check, and reports each once. It reports only what it
  // still takes for a shadow, which includes the cycles before its winner's arb_res.
  function automatic void hold_lose_auto();
    if (lost_pct == 0) return;
    foreach (model.kept[i]) begin
      if (model.kept[i].lose_at != 0 || !model.kept[i].shadow) continue;
      model.kept[i].lose_at = '1;
      lost_rng ^= lost_rng << 13;
      lost_rng ^= lost_rng >> 17;
      lost_rng ^= lost_rng << 5;
      if (lost_rng % 100 < lost_pct)
        model.kept[i].lose_at = ((model.kept[i].visible > cycle) ? model.kept[i].visible : cycle) +
                                (lost_rng >> 8) % 4;
    end
    if (lost_q.size() > 0) return;
    foreach (model.kept[i]) begin
      kept_t k;
      k = model.kept[i];
      if (k.lost || k.lose_at == 0 || k.lose_at > cycle) continue;
      model.kept[i].lose_at = '1;
      if (k.check == 0 && (k.shadow || k.resolved != '1 && cycle <= k.resolved + 2)) begin
        shadow_lost(k.handle);
        return;
      end
    end
  endfunction

  function automatic void hold_offer_auto();
    int low_old[64];
    int low_new[64];
    if (!cand_auto || cand_q.size() > 0 || cand_inflight.size() > 0 || cycle < cand_idle_until) return;
    if (model.kept.size() == 0) return;
    for (int c = 0; c < 64; c++) begin
      low_old[c] = -1;
      low_new[c] = -1;
    end
    foreach (model.kept[i]) begin
      int c;
      c = model.kept[i].channel;
      if (model.kept[i].shadow || model.kept[i].lost) continue;
      if (model.kept[i].new_session) begin
        if (low_new[c] < 0 || model.is_before(c, model.kept[i].first, model.kept[low_new[c]].first))
          low_new[c] = i;
      end else if (low_old[c] < 0 || model.is_before(c, model.kept[i].first, model.kept[low_old[c]].first)) begin
        low_old[c] = i;
      end
    end
    // A channel with a diversion in flight goes first, so releases and offers meet it.
    for (int c = 0; c < 64; c++)
      if (model.divert_seen(c) && hold_offer_channel(c, low_old[c], low_new[c])) return;
    for (int n = 0; n < 64; n++) begin
      int c;
      c = (cand_next_channel + n) % 64;
      if (hold_offer_channel(c, low_old[c], low_new[c])) begin
        cand_next_channel = (c + 1) % 64;
        return;
      end
    end
  endfunction

  // ONE CYCLE
  // Inputs change at the falling edge. The handshakes and the model step wait half a cycle
  // more, so the ready outputs have settled on the new inputs.
  bit running;

  task automatic cycle_work();
    bit [5:0] done_channels[$];
    hdr_t hdr[S];
    cand_t cand;
    bit fix_offer, fix_handle, cand_offer, free, both, want_fix, want_cand;
    bit lost_valid;
    bit [9:0] lost_handle;
    bit [5:0] lost_channel;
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
    lanes_admit();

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
      hdr[l] = cur_hdr[l];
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

    // hold side: ready handles, busy channels, E read, candidates
    for (int g = 0; g < S; g++) begin
      handle_step_t h;
      h = model.hdl_shown(g, cycle);
      hold_hdl_valid[g] = rst_n && !clear && h.valid;
      hold_hdl_handle[g*10+:10] = h.handle;
    end
    hold_chan_busy = model.busy_vector(cycle);
    if (exp_random) exp_channel_next = 6'(urand(64));
    hold_exp_channel = exp_channel_next;
    exp_armed = rst_n && !clear && model.valid_early[exp_channel_next];
    exp_want = model.e_early[exp_channel_next];
    if (session_random) sess_rd_channel = exp_channel_next;
    session_armed = session_random && rst_n && !clear && model.valid_early[sess_rd_channel];
    session_want = model.session_early[sess_rd_channel];
    hold_lose_auto();
    lost_valid = 0;
    lost_handle = 10'(lost_rng);
    lost_channel = 6'(lost_rng >> 10);
    if (lost_q.size() > 0 && lost_q[0].at <= cycle && rst_n && !clear) begin
      lost_t r;
      r = lost_q.pop_front();
      lost_valid = 1;
      lost_handle = r.handle;
      lost_channel = r.channel;
      lost_sent++;
    end
    hold_shadow_lost_valid = lost_valid;
    hold_shadow_lost_handle = lost_handle;
    hold_shadow_lost_channel = lost_channel;
    hold_offer_auto();
    cand_offer = cand_q.size() > 0 && cand_inflight.size() == 0;
    hold_cand_valid = cand_offer;
    model.port_valid = cand_offer;
    if (cand_offer) model.port_channel = cand_q[0].channel;
    if (cand_offer) begin
      hold_cand_release = cand_q[0].is_release;
      hold_cand_channel = cand_q[0].channel;
      hold_cand_handle = cand_q[0].handle;
      hold_cand_seq = cand_q[0].seq;
      hold_cand_count = 16'(cand_q[0].count);
      hold_cand_index = 16'(cand_q[0].index);
      hold_cand_good = cand_q[0].good;
      hold_cand_start = cand_q[0].start;
      hold_cand_recovered = cand_q[0].recovered;
    end else begin
      hold_cand_release = 1'(rnd());
      hold_cand_channel = 6'(rnd());
      hold_cand_handle = 10'(rnd());
      hold_cand_seq = {rnd(), rnd()};
      hold_cand_count = 16'(rnd());
      hold_cand_index = 16'(rnd());
      hold_cand_good = 1'(rnd());
      hold_cand_start = 1'(rnd());
      hold_cand_recovered = 1'(rnd());
    end

    // rebuilt header
    fix_offer = fix_q.size() > 0 && fix_q[0].offered <= cycle;
    fix_hdr_valid = fix_offer;
    if (fix_offer) begin
      fix_hdr_kind = fix_q[0].hdr.kind;
      fix_hdr_channel = fix_q[0].hdr.channel;
      fix_hdr_session = fix_q[0].hdr.session;
      fix_hdr_seq = fix_q[0].hdr.seq;
      fix_hdr_count = fix_q[0].hdr.count[15:0];
      fix_hdr_plen = fix_q[0].hdr.plen[10:0];
      fix_hdr_time = fix_q[0].hdr.time_stamp;
    end else begin
      fix_hdr_kind = 3'(rnd());
      fix_hdr_channel = 6'(rnd());
      fix_hdr_session = {rnd(), rnd(), rnd()};
      fix_hdr_seq = {rnd(), rnd()};
      fix_hdr_count = 16'(rnd());
      fix_hdr_plen = 11'(rnd());
      fix_hdr_time = {rnd(), rnd()};
    end

    // Slot 0: a free cycle goes to the rebuilt header, except that the candidate goes first
    // after a rebuilt header won a cycle both waited in.
    #0.5;
    free = rst_n && !clear && !quiesce && rx_hdr_valid == '0;
    // A rebuilt header waits while its source shows no handle, while the previous one is in
    // stage 1, and while a kept rebuilt decision takes the handle.
    begin
      handle_step_t h;
      h = model.hdl_shown(FIX, cycle);
      fix_handle = h.valid && fix_last_taken + 1 != cycle && model.hdl_last_take[FIX] != cycle;
    end
    both = fix_offer && fix_handle && cand_offer;
    want_fix = free && fix_offer && fix_handle && !(both && model.cand_turn);
    want_cand = free && cand_offer && !(both && !model.cand_turn);
    if (fix_offer ? fix_hdr_ready !== want_fix : fix_hdr_ready === 1'b1 && !free)
      fail($sformatf("fix_hdr_ready %b, expected %b (free %b, candidate waiting %b)", fix_hdr_ready,
                     want_fix, free, cand_offer));
    if (cand_offer ? hold_cand_ready !== want_cand : hold_cand_ready === 1'b1 && !free)
      fail($sformatf("hold_cand_ready %b, expected %b (free %b, rebuilt header waiting %b)",
                     hold_cand_ready, want_cand, free, fix_offer));
    hdr[FIX].valid = 0;
    cand.valid = 0;
    if (fix_offer && fix_hdr_ready === 1'b1) begin
      fix_offer_t o;
      o = fix_q.pop_front();
      hdr[FIX] = o.hdr;
      hdr[FIX].valid = 1;
      fix_taken++;
      fix_last_taken = cycle;
      if (both) begin
        model.cand_turn = 1;
        contended_fix++;
      end
    end
    if (cand_offer && hold_cand_ready === 1'b1) begin
      cand = cand_q.pop_front();
      cand.valid = 1;
      cand_taken++;
      if (both) contended_cand++;
      model.cand_turn = 0;
      cand_idle_until = cycle + 2;
    end

    // reference state as CHAN_STATE shows it in the next cycle
    stat_valid = model.valid[stat_next];
    stat_e = model.expect_seq[stat_next];
    stat_pending = model.pending(stat_next);
    stat_lanes = model.in_lanes[stat_next];
    stat_resetting = model.reset_active && model.reset_channel == stat_next;
    if (rst_n && !clear) begin
      model.step(cycle, hdr, cur_fc, cand, quiesce, done_channels, cur_admit, next_admit, cur_reset,
                 cur_reset_channel, lost_valid, lost_handle, lost_channel);
      if (cand.valid) cand_inflight.push_back(cand);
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

  // Rebuilt header, offered from the coming cycle until taken.
  function automatic void fix_send(int ch, bit [79:0] session, longint unsigned seq,
                                   int unsigned count, bit [2:0] kind = KIND_DATA);
    fix_offer_t o;
    o.hdr.valid = 1;
    o.hdr.kind = kind;
    o.hdr.channel = ch[5:0];
    o.hdr.session = session;
    o.hdr.seq = seq;
    o.hdr.count = count;
    o.hdr.plen = 20 + urand(1400);
    o.hdr.poff = 0;
    o.hdr.time_stamp = {32'h6000_0000 + cycle[31:0], rnd()};
    o.hdr.tag = 0;
    o.offered = cycle;
    fix_q.push_back(o);
  endfunction

  // Hold candidate, offered from the coming cycle until taken.
  function automatic void offer(int ch, bit [9:0] handle, longint unsigned seq, int unsigned count,
                                int unsigned index = 0, bit good = 1, bit recovered = 0,
                                bit start = 0);
    cand_t c;
    c.valid = 1;
    c.is_release = 0;
    c.channel = ch[5:0];
    c.handle = handle;
    c.seq = seq;
    c.count = count;
    c.index = index;
    c.good = good;
    c.start = start;
    c.recovered = recovered;
    cand_q.push_back(c);
  endfunction

  // Lost report of a shadow's handle in the coming cycle, or delay cycles later.
  function automatic void shadow_lost(bit [9:0] handle, int delay = 0);
    lost_t r;
    r.at = cycle + delay;
    r.handle = handle;
    r.channel = 6'(lost_rng);
    foreach (model.kept[i]) if (model.kept[i].handle == handle) r.channel = model.kept[i].channel;
    lost_q.push_back(r);
  endfunction

  function automatic void release_range(int ch, longint unsigned range_end);
    cand_t c;
    c.valid = 1;
    c.is_release = 1;
    c.channel = ch[5:0];
    c.handle = 0;
    c.seq = range_end;
    c.count = 0;
    c.index = 0;
    c.good = 1;
    c.start = 0;
    c.recovered = 0;
    cand_q.push_back(c);
  endfunction

  task automatic wait_slot0();
    int n;
    n = 0;
    while ((cand_q.size() > 0 || fix_q.size() > 0) && n < 200) begin
      tick();
      n++;
    end
    if (n >= 200) fail("slot 0 offer never taken");
  endtask

  // Handle of a kept packet of a channel, by its first undelivered sequence.
  function automatic bit [9:0] kept_handle(int ch, longint unsigned first);
    foreach (model.kept[i])
      if (model.kept[i].channel == ch && model.kept[i].first == first) return model.kept[i].handle;
    fail($sformatf("no kept packet of channel %0d at %0d", ch, first));
    return 0;
  endfunction

  function automatic void expect_dec(int line, bit [1:0] action, longint unsigned seq = 0,
                                     int skip = -1, int flags = -1, int epoch = -1);
    hand_dec_t h;
    h.due = cycle + 2;
    h.action = action;
    h.seq = seq;
    h.skip = skip;
    h.flags = flags;
    h.epoch = epoch;
    hand_dec[line].push_back(h);
  endfunction

  // Expected decision of the next rebuilt header taken.
  function automatic void expect_fix(bit [1:0] action, longint unsigned seq = 0, int skip = -1,
                                     int flags = -1);
    hand_dec_t h;
    h.due = 0;
    h.action = action;
    h.seq = seq;
    h.skip = skip;
    h.flags = flags;
    h.epoch = -1;
    hand_dec[FIX].push_back(h);
  endfunction

  // Expected answer to the next candidate, due two cycles after its transfer.
  function automatic void expect_grant(bit [1:0] action, longint unsigned seq = 0, int skip = -1,
                                       int flags = -1);
    hand_dec_t h;
    h.due = 0;
    h.action = action;
    h.seq = seq;
    h.skip = skip;
    h.flags = flags;
    h.epoch = -1;
    hand_grant.push_back(h);
  endfunction

  function automatic void expect_res(int g, bit bad);
    hand_res_t h;
    h.source = g;
    h.bad = bad;
    hand_res.push_back(h);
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
  task automatic check_stat(int ch, int want_valid = -1, longint want_expect = -1,
                            int want_lanes = -1);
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
    if (want_lanes >= 0 && stat_state[5:3] !== want_lanes[2:0])
      fail($sformatf("channel %0d: packets in lanes %0d, expected %0d", ch, stat_state[5:3], want_lanes));
  endtask

  // Drops everything the testbench expects after cycle t (datapath clear or reset).
  function automatic void flush(longint unsigned t);
    model.datapath_clear(t);
    for (int l = 0; l < LANES; l++) begin
      lane_q[l].delete();
      lane_finish[l] = 0;
      divert_plan[l].delete();
    end
    for (int l = 0; l < L; l++)
      for (int c = 0; c < 64; c++) mark_valid[l][c] = 0;
    for (int l = 0; l < LANES; l++) next_admit[l].valid = 0;
    for (int l = 0; l < L; l++) begin
      fc_sched[l].delete();
      hand_chk[l].delete();
    end
    for (int g = 0; g < S; g++)
      while (hand_dec[g].size() > 0 && hand_dec[g][$].due > t) void'(hand_dec[g].pop_back());
    cand_q.delete();
    cand_inflight.delete();
    lost_q.delete();
    fix_q.delete();
    hand_grant.delete();
    hand_res.delete();
  endfunction

  // The hold side offers until nothing is kept, for at most a number of cycles.
  task automatic drain_hold(int limit);
    for (int n = 0; n < limit && model.kept.size() > 0; n++) tick();
    checks++;
    if (model.kept.size() != 0)
      fail($sformatf("%0d packets still kept in hold after %0d cycles", model.kept.size(), limit));
  endtask

  task automatic drain();
    int n;
    n = 0;
    while (n < 3000) begin
      bit busy;
      busy = cand_q.size() > 0 || fix_q.size() > 0 || lost_q.size() > 0;
      for (int l = 0; l < LANES; l++) if (lane_q[l].size() > 0) busy = 1;
      for (int l = 0; l < L; l++) if (fc_sched[l].size() > 0) busy = 1;
      if (!busy) break;
      tick();
      n++;
    end
    idle(6);
  endtask

  task automatic finish_test();
    int fd;
    string verdict;
    for (int l = 0; l < LANES; l++)
      if (lane_q[l].size() != 0) fail($sformatf("lane %0d: %0d packets never done", l, lane_q[l].size()));
    for (int g = 0; g < S; g++)
      if (hand_dec[g].size() != 0) fail($sformatf("source %0d: hand decision checks left", g));
    for (int l = 0; l < L; l++)
      if (hand_chk[l].size() != 0) fail($sformatf("lane %0d: hand check results left", l));
    if (hand_grant.size() != 0) fail($sformatf("%0d hand grant checks left", hand_grant.size()));
    if (hand_res.size() != 0) fail($sformatf("%0d hand arb_res checks left", hand_res.size()));
    if (checks == 0) fail("nothing was checked");
    if (trace) begin
      foreach (model.kept[i])
        if (i < 30)
          $display("kept h%0d ch%0d first %0d count %0d check %0d shadow %0d new %0d retry %0d; channel E %0d waiting %0d draining %0d pending %0d lanes %0d",
                   model.kept[i].handle, model.kept[i].channel, model.kept[i].first, model.kept[i].count,
                   model.kept[i].check, model.kept[i].shadow, model.kept[i].new_session, model.kept[i].retry,
                   model.expect_seq[model.kept[i].channel], model.new_waiting[model.kept[i].channel],
                   model.draining[model.kept[i].channel], model.pending(model.kept[i].channel),
                   model.in_lanes[model.kept[i].channel]);
    end
    verdict = (errors == 0) ? "PASS" : $sformatf("FAIL %0d errors", errors);
    $display("events: direct %0d duplicate %0d old session %0d session %0d hold drop %0d heartbeat %0d eos %0d reset drop %0d",
             model.total_events[EV_DIRECT], model.total_events[EV_DUPLICATE],
             model.total_events[EV_OLD_SESSION], model.total_events[EV_SESSION],
             model.total_events[EV_HOLD_DROP], model.total_events[EV_HEARTBEAT],
             model.total_events[EV_EOS], model.total_events[EV_CHAN_RESET_DROP]);
    $display("actions: discard %0d direct %0d hold %0d shadow %0d; grants: discard %0d direct %0d hold %0d shadow %0d",
             model.total_actions[0], model.total_actions[1], model.total_actions[2],
             model.total_actions[3], model.total_grants[0], model.total_grants[1],
             model.total_grants[2], model.total_grants[3]);
    $display("arb_res %0d, diversions %0d, follows %0d, E reads %0d, session reads %0d, wake cycles %0d, kept packets left %0d",
             res_seen, diverted, followed, exp_reads, session_reads, wakes_seen, model.kept.size());
    $display("candidates while a diversion was in flight: releases %0d, offers %0d; releases held for a line lane %0d",
             model.flight_releases, model.flight_offers, model.lane_releases);
    $display("ready handles withheld for want of a free handle: %0d", model.hdl_withheld);
    $display("promotions %0d, granted %0d, ended with no shadow %0d; copies of a heartbeat span held %0d",
             model.promotions, model.promo_grants, model.promo_lost, model.span_holds);
    $display("first packets held for want of a clear way: %0d", model.first_holds);
    $display("lost reports %0d: shadows %0d, promoted shadows %0d, changing nothing %0d",
             lost_sent, model.lost_shadows, model.lost_promoted, model.lost_other);
    $display("%s: %s (%0d checks, %0d decisions, %0d direct, %0d check results, %0d grants, %0d cycles)",
             test_name, verdict, checks, dec_seen, direct_seen, chk_seen, grant_seen, cycle);
    if (res_path != "") begin
      fd = $fopen(res_path, "w");
      $fdisplay(fd, "%s", verdict);
      $fdisplay(fd, "%0d checks, %0d decisions, %0d direct, %0d check results, %0d grants, %0d cycles",
                checks, dec_seen, direct_seen, chk_seen, grant_seen, cycle);
      $fclose(fd);
    end
    $finish;
  endtask

  // HOLD SIDE HELPERS
  localparam int LA = 0;
  localparam int LB = 1;
  localparam int LR = 2;
  localparam int LREC = 3;

  function automatic int kept_index(int ch, longint unsigned first, int count = -1);
    foreach (model.kept[i])
      if (model.kept[i].channel == ch && model.kept[i].first == first &&
          (count < 0 || model.kept[i].count == count))
        return i;
    return -1;
  endfunction

  // Offers a kept packet from its first undelivered sequence and expects the answer.
  task automatic offer_kept(int ch, longint unsigned first, bit [1:0] action, longint unsigned seq = 0,
                            int skip = -1, int flags = -1, bit start = 0, int count = -1);
    int i;
    i = kept_index(ch, first, count);
    if (i < 0) begin
      fail($sformatf("channel %0d: no kept packet at %0d to offer", ch, first));
      return;
    end
    offer(ch, model.kept[i].handle, first, model.kept[i].count, model.kept[i].index,
          model.kept[i].check == 1, model.kept[i].recovered, start);
    expect_grant(action, seq, skip, flags);
    wait_slot0();
    idle(4);
  endtask

  // A range release compares the action only.
  task automatic release_expect(int ch, longint unsigned range_end, bit [1:0] action);
    release_range(ch, range_end);
    expect_grant(action, 0, -1, -2);
    wait_slot0();
    idle(4);
  endtask

  // The first packet of a committed session, offered once the old one has drained.
  task automatic session_start(int ch, longint unsigned first, bit recovered = 0);
    offer_kept(ch, first, ACT_DIRECT, first, 0, {recovered, 2'b10}, 1);
  endtask

`ifdef ARB_FIX_TESTS
  `include "arb_fix_tests.svh"
`else
  `include "arb_tests.svh"
`endif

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
    res_seen = 0;
    grant_seen = 0;
    duplicates_seen = 0;
    diverted = 0;
    exp_reads = 0;
    wakes_seen = 0;
    lost_pct = 0;
    lost_sent = 0;
    session_reads = 0;
    session_random = 1;
    session_armed = 0;
    followed = 0;
    lat_min = 3;
    lat_max = 8;
    stall_pct = 0;
    divert_pct = 0;
    admit_wait = 1;
    max_cycles = 200000;
    cand_auto = 0;
    cand_next_channel = 0;
    release_wait = 0;
    for (int c = 0; c < 64; c++) begin
      range_start_seen[c] = '1;
      range_end_seen[c] = '1;
      release_at[c] = 0;
      release_held[c] = 0;
    end
    cand_idle_until = 0;
    fix_taken = 0;
    contended_fix = 0;
    contended_cand = 0;
    fix_last_taken = 0;
    cand_taken = 0;
    exp_random = 1;
    exp_channel_next = 0;
    exp_armed = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "arb_decide";
    if (!$value$plusargs("res=%s", res_path)) res_path = "";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    trace = $test$plusargs("trace");
    model.trace = trace;
    // +handles=n makes the hold side bind only handles below n, so it runs out of handles
    if ($value$plusargs("handles=%d", model.hdl_pool)) $display("hold side binds handles below %0d", model.hdl_pool);
    rng_state = 32'h9E37_79B9 ^ (seed * 32'h85EB_CA6B);
    if (rng_state == 0) rng_state = 1;
    lost_rng = rng_state ^ 32'h5bd1_e995;
    if (lost_rng == 0) lost_rng = 1;
    for (int l = 0; l < L; l++) begin
      cur_hdr[l].valid = 0;
      next_tag[l] = 0;
    end
    for (int l = 0; l < LANES; l++) begin
      lane_finish[l] = 0;
      lane_stop[l] = 0;
      next_admit[l].valid = 0;
      next_admit[l].divert = 0;
      next_admit[l].follow = 0;
      next_admit[l].index = 0;
      next_admit[l].channel = 0;
    end
    for (int l = 0; l < L; l++)
      for (int c = 0; c < 64; c++) mark_valid[l][c] = 0;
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
    msg_admit_valid = '0;
    msg_admit_divert = '0;
    msg_admit_index = '0;
    msg_admit_channel = '0;
    msg_admit_follow = '0;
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
    hold_hdl_valid = '0;
    hold_hdl_handle = '0;
    hold_cand_valid = 0;
    hold_cand_release = 0;
    hold_cand_channel = '0;
    hold_cand_handle = '0;
    hold_cand_seq = '0;
    hold_cand_count = '0;
    hold_cand_index = '0;
    hold_cand_good = 0;
    hold_cand_start = 0;
    hold_cand_recovered = 0;
    hold_exp_channel = '0;
    hold_chan_busy = '0;
    hold_shadow_lost_valid = 0;
    hold_shadow_lost_handle = '0;
    hold_shadow_lost_channel = '0;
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
