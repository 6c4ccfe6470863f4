// Designer smoke test of the arbiter's hold ports, with small hold and message unit models.
module tb_arb_smoke;

  /* verilator lint_off UNUSEDPARAM */
  `include "hfh_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int L = 4;
  localparam int S = 5;
  localparam int H_W = 10;
  localparam logic [1:0] DISCARD = 2'd0;
  localparam logic [1:0] DIRECT = 2'd1;
  localparam logic [1:0] HOLD = 2'd2;
  localparam logic [1:0] SHADOW = 2'd3;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic rst_n;
  logic clear;
  logic quiesce;

  // LINES
  logic [L-1:0] rx_hdr_valid;
  logic [L*3-1:0] rx_hdr_kind;
  logic [L*6-1:0] rx_hdr_channel;
  logic [L*80-1:0] rx_hdr_session;
  logic [L*64-1:0] rx_hdr_seq;
  logic [L*16-1:0] rx_hdr_count;
  logic [L*64-1:0] rx_hdr_time;
  logic [L*4-1:0] rx_hdr_tag;
  logic [L-1:0] rx_fc_valid;
  logic [L-1:0] rx_fc_bad;
  logic [L*4-1:0] rx_fc_tag;
  logic [64*3-1:0] chan_prof;
  logic [8*HFH_PROF_W-1:0] prof;

  // DECISIONS AND CHECKS
  wire [L-1:0] arb_dec_valid;
  wire [L*2-1:0] arb_dec_action;
  wire [L*6-1:0] arb_dec_channel;
  wire [L*64-1:0] arb_dec_seq;
  wire [L*16-1:0] arb_dec_skip;
  wire [L*16-1:0] arb_dec_count;
  wire [L*3-1:0] arb_dec_flags;
  wire [L*H_W-1:0] arb_dec_handle;
  wire [L*H_W-1:0] arb_dec_winner;
  wire [L-1:0] arb_chk_valid;
  wire [L-1:0] arb_chk_bad;
  wire [L*64-1:0] arb_chk_first;
  wire [L*64-1:0] arb_chk_end;
  logic [5:0] msg_done_valid;
  logic [6*6-1:0] msg_done_channel;
  wire [HFH_AM_EV_N*3-1:0] arb_event;

  // REBUILT PACKETS
  logic fix_hdr_valid;
  wire fix_hdr_ready;
  logic [5:0] fix_hdr_channel;
  logic [63:0] fix_hdr_seq;
  logic [15:0] fix_hdr_count;
  wire fix_dec_valid;
  wire [1:0] fix_dec_action;
  wire [H_W-1:0] fix_dec_handle;
  wire [63:0] fix_dec_seq;
  wire [2:0] fix_dec_flags;
  wire [H_W-1:0] fix_dec_winner;
  wire fix_chk_valid;

  // HOLD PORTS
  logic [S-1:0] hold_hdl_valid;
  logic [S*H_W-1:0] hold_hdl_handle;
  wire [S-1:0] arb_res_valid;
  wire [S-1:0] arb_res_bad;
  wire [S*H_W-1:0] arb_res_handle;
  logic hold_cand_valid;
  wire hold_cand_ready;
  logic hold_cand_release;
  logic [5:0] hold_cand_channel;
  logic [H_W-1:0] hold_cand_handle;
  logic [63:0] hold_cand_seq;
  logic [15:0] hold_cand_count;
  logic [15:0] hold_cand_index;
  logic hold_cand_good;
  logic hold_cand_start;
  logic hold_cand_recovered;
  wire arb_grant_valid;
  wire [1:0] arb_grant_action;
  wire [H_W-1:0] arb_grant_handle;
  wire [63:0] arb_grant_seq;
  wire [15:0] arb_grant_skip;
  wire [2:0] arb_grant_flags;
  wire [H_W-1:0] arb_grant_winner;
  logic [5:0] hold_exp_channel;
  wire [63:0] arb_exp_value;
  wire [63:0] arb_wake;
  logic [5:0] msg_admit_valid;
  logic [5:0] msg_admit_divert;
  logic [6*16-1:0] msg_admit_index;
  logic [6*6-1:0] msg_admit_channel;
  logic [5:0] msg_admit_follow;  // this model never follows
  wire [3:0] arb_dec_epoch;
  logic [63:0] hold_chan_busy;
  logic hold_shadow_lost_valid;
  logic [H_W-1:0] hold_shadow_lost_handle;
  logic chan_rst_valid;
  wire arb_chan_clear_valid;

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
      .rx_hdr_plen({L{11'd64}}),
      .rx_hdr_poff('0),
      .rx_hdr_time(rx_hdr_time),
      .rx_hdr_tag(rx_hdr_tag),
      .rx_hdr_fec('0),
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
      .arb_dec_plen(),
      .arb_dec_poff(),
      .arb_dec_moff(),
      .arb_dec_lenfmt(),
      .arb_dec_seqw(),
      .arb_dec_time(),
      .arb_dec_flags(arb_dec_flags),
      .arb_chk_valid(arb_chk_valid),
      .arb_chk_bad(arb_chk_bad),
      .arb_chk_channel(),
      .arb_chk_first(arb_chk_first),
      .arb_chk_end(arb_chk_end),
      .arb_chk_time(),
      .msg_done_valid(msg_done_valid),
      .msg_done_channel(msg_done_channel),
      .chan_rst_valid(chan_rst_valid),
      .chan_rst_channel('0),
      .chan_rst_busy(),
      .arb_chan_clear_valid(arb_chan_clear_valid),
      .arb_chan_clear_channel(),
      .stat_channel('0),
      .stat_expect(),
      .stat_state(),
      .arb_event(arb_event),
      .req_chan_open('1),
      .rec_unsolicited(1'b1),
      .sess_rd_channel('0),
      .sess_rd_session(),
      .arb_fx_event(),
      .fix_hdr_valid(fix_hdr_valid),
      .fix_hdr_ready(fix_hdr_ready),
      .fix_hdr_kind(3'd0),
      .fix_hdr_channel(fix_hdr_channel),
      .fix_hdr_session(80'h1),
      .fix_hdr_seq(fix_hdr_seq),
      .fix_hdr_count(fix_hdr_count),
      .fix_hdr_plen(11'd64),
      .fix_hdr_time('0),
      .fix_dec_valid(fix_dec_valid),
      .fix_dec_action(fix_dec_action),
      .fix_dec_handle(fix_dec_handle),
      .fix_dec_channel(),
      .fix_dec_seq(fix_dec_seq),
      .fix_dec_skip(),
      .fix_dec_count(),
      .fix_dec_plen(),
      .fix_dec_poff(),
      .fix_dec_moff(),
      .fix_dec_lenfmt(),
      .fix_dec_seqw(),
      .fix_dec_time(),
      .fix_dec_flags(fix_dec_flags),
      .fix_chk_valid(fix_chk_valid),
      .fix_chk_bad(),
      .fix_chk_channel(),
      .fix_chk_first(),
      .fix_chk_end(),
      .fix_chk_time(),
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
      .hold_shadow_lost_channel(6'd0)
  );

  int cycle;
  int errors;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string what);
    $display("%0d: FAIL %s", cycle, what);
    errors++;
  endtask

  // HOLD MODEL: HANDLES
  // A taken handle is replaced two cycles after the take at the earliest, as hfh_hold does.
  logic [H_W-1:0] next_handle;
  logic [S-1:0] hdl_block;  // sources held without a handle by the test
  int live_handles[$];

  always @(posedge clk) begin
    logic [S-1:0] take;
    for (int g = 0; g < L; g++) take[g] = arb_dec_valid[g] && arb_dec_action[g*2+:2] != DISCARD;
    take[4] = fix_dec_valid && fix_dec_action != DISCARD;
    for (int g = 0; g < S; g++) begin
      if (take[g]) begin
        if (!hold_hdl_valid[g]) fail($sformatf("source %0d took a handle that was not ready", g));
        if (g < L && arb_dec_handle[g*H_W+:H_W] != hold_hdl_handle[g*H_W+:H_W])
          fail($sformatf("line %0d decision carries handle %0d, ready %0d", g,
                         arb_dec_handle[g*H_W+:H_W], hold_hdl_handle[g*H_W+:H_W]));
        if (g == 4 && fix_dec_handle != hold_hdl_handle[4*H_W+:H_W])
          fail("fix decision carries a handle that is not the ready one");
        live_handles.push_back(int'(hold_hdl_handle[g*H_W+:H_W]));
        hold_hdl_valid[g] <= 1'b0;
      end else if (hdl_block[g]) begin
        hold_hdl_valid[g] <= 1'b0;
      end else if (!hold_hdl_valid[g]) begin
        hold_hdl_valid[g] <= 1'b1;
        hold_hdl_handle[g*H_W+:H_W] <= next_handle + H_W'(g);
        next_handle <= next_handle + H_W'(8);
      end
    end
  end

  // MESSAGE UNIT MODEL
  // Every direct packet is reported admitted after 4 cycles (or diverted when the test asks)
  // and done after 12.
  typedef struct {
    int due;
    int lane;
    logic [5:0] channel;
    int count;
  } lane_pkt_t;
  lane_pkt_t admits[$];
  lane_pkt_t dones[$];
  int divert_index[6];
  bit done_stop;  // the lanes keep every packet

  task automatic lane_push(input int lane, input logic [5:0] channel, input int count);
    lane_pkt_t p;
    p.due = cycle + 4;
    p.lane = lane;
    p.channel = channel;
    p.count = count;
    admits.push_back(p);
    p.due = cycle + 12;
    dones.push_back(p);
  endtask

  logic [2:0] grant_release_q;  // release flag of the candidate, to its grant

  always @(posedge clk) begin
    msg_admit_valid <= '0;
    msg_done_valid  <= '0;
    for (int m = 0; m < L; m++) begin
      if (arb_dec_valid[m] && arb_dec_action[m*2+:2] == DIRECT)
        lane_push(m, arb_dec_channel[m*6+:6], int'(arb_dec_count[m*16+:16]));
    end
    if (fix_dec_valid && fix_dec_action == DIRECT) lane_push(4, 6'd0, 1);
    if (arb_grant_valid && arb_grant_action == DIRECT && !grant_release_q[1])
      lane_push(5, 6'd0, 1);
    for (int m = 0; m < 6; m++) begin
      foreach (admits[k]) begin
        if (admits[k].lane == m && admits[k].due <= cycle) begin
          msg_admit_valid[m] <= 1'b1;
          msg_admit_channel[m*6+:6] <= admits[k].channel;
          msg_admit_divert[m] <= divert_index[m] >= 0;
          msg_admit_index[m*16+:16] <= divert_index[m] >= 0 ? 16'(divert_index[m]) :
              16'(admits[k].count);
          divert_index[m] = -1;
          admits.delete(k);
          break;
        end
      end
      foreach (dones[k]) begin
        if (!done_stop && dones[k].lane == m && dones[k].due <= cycle) begin
          msg_done_valid[m] <= 1'b1;
          msg_done_channel[m*6+:6] <= dones[k].channel;
          dones.delete(k);
          break;
        end
      end
    end
  end

  // CAPTURE
  typedef struct {
    int cycle;
    logic [1:0] action;
    logic [63:0] seq;
    logic [15:0] skip;
    logic [15:0] count;
    logic [2:0] flags;
    logic [H_W-1:0] handle;
    logic [H_W-1:0] winner;
  } dec_t;
  dec_t decs[L][$];
  dec_t fix_decs[$];
  dec_t grants[$];
  typedef struct {
    int cycle;
    logic bad;
    logic [H_W-1:0] handle;
  } res_t;
  res_t results[S][$];
  typedef struct {
    int cycle;
    logic bad;
    logic [63:0] first;
    logic [63:0] last;
  } chk_t;
  chk_t chks[L][$];
  int clear_cycle;
  int ev_total[HFH_AM_EV_N];
  logic [63:0] wake_seen;

  always @(posedge clk) begin
    grant_release_q <= {grant_release_q[1:0], hold_cand_valid && hold_cand_ready && hold_cand_release};
    if (rst_n) begin
      for (int l = 0; l < L; l++) begin
        if (arb_dec_valid[l]) begin
          dec_t d;
          d.cycle = cycle;
          d.action = arb_dec_action[l*2+:2];
          d.seq = arb_dec_seq[l*64+:64];
          d.skip = arb_dec_skip[l*16+:16];
          d.count = arb_dec_count[l*16+:16];
          d.flags = arb_dec_flags[l*3+:3];
          d.handle = arb_dec_handle[l*H_W+:H_W];
          d.winner = arb_dec_winner[l*H_W+:H_W];
          decs[l].push_back(d);
        end
      end
      if (fix_dec_valid) begin
        dec_t d;
        d.cycle = cycle;
        d.action = fix_dec_action;
        d.seq = fix_dec_seq;
        d.flags = fix_dec_flags;
        d.handle = fix_dec_handle;
        fix_decs.push_back(d);
      end
      if (arb_grant_valid) begin
        dec_t d;
        d.cycle = cycle;
        d.action = arb_grant_action;
        d.seq = arb_grant_seq;
        d.skip = arb_grant_skip;
        d.flags = arb_grant_flags;
        d.handle = arb_grant_handle;
        d.winner = arb_grant_winner;
        grants.push_back(d);
      end
      for (int l = 0; l < L; l++) begin
        if (arb_chk_valid[l]) begin
          chk_t c;
          c.cycle = cycle;
          c.bad = arb_chk_bad[l];
          c.first = arb_chk_first[l*64+:64];
          c.last = arb_chk_end[l*64+:64];
          chks[l].push_back(c);
        end
      end
      if (arb_chan_clear_valid) clear_cycle = cycle;
      for (int g = 0; g < S; g++) begin
        if (arb_res_valid[g]) begin
          res_t r;
          r.cycle = cycle;
          r.bad = arb_res_bad[g];
          r.handle = arb_res_handle[g*H_W+:H_W];
          results[g].push_back(r);
        end
      end
      for (int e = 0; e < HFH_AM_EV_N; e++) ev_total[e] += int'(arb_event[e*3+:3]);
      wake_seen <= wake_seen | arb_wake;
    end
  end

  // STIMULUS
  logic [3:0] tags[L];

  task automatic header(input int line, input longint unsigned seq, input int count,
                        input int own = -1, input logic [2:0] kind = 3'd0,
                        input logic [79:0] session = 80'h1);
    rx_hdr_valid[line] <= 1'b1;
    rx_hdr_kind[line*3+:3] <= kind;
    rx_hdr_channel[line*6+:6] <= 6'd0;
    rx_hdr_session[line*80+:80] <= session;
    rx_hdr_seq[line*64+:64] <= seq;
    rx_hdr_count[line*16+:16] <= 16'(count);
    rx_hdr_time[line*64+:64] <= 64'(cycle);
    rx_hdr_tag[line*4+:4] <= tags[line];
    if (own >= 0) begin
      rx_fc_valid[line] <= 1'b1;
      rx_fc_bad[line] <= own[0];
      rx_fc_tag[line*4+:4] <= tags[line];
    end
    @(posedge clk);
    rx_hdr_valid[line] <= 1'b0;
    rx_fc_valid[line]  <= 1'b0;
    tags[line] = tags[line] + 4'd1;
  endtask

  // Frame check of the line's last header.
  task automatic check(input int line, input bit bad);
    rx_fc_valid[line] <= 1'b1;
    rx_fc_bad[line] <= bad;
    rx_fc_tag[line*4+:4] <= tags[line] - 4'd1;
    @(posedge clk);
    rx_fc_valid[line] <= 1'b0;
  endtask

  task automatic offer(input logic [H_W-1:0] handle, input longint unsigned seq, input int count,
                       input int index = 0, input bit good = 1'b1, input bit range = 1'b0,
                       input bit recovered = 1'b0, input bit start = 1'b0);
    hold_cand_valid <= 1'b1;
    hold_cand_release <= range;
    hold_cand_channel <= 6'd0;
    hold_cand_handle <= handle;
    hold_cand_seq <= seq;
    hold_cand_count <= 16'(count);
    hold_cand_index <= 16'(index);
    hold_cand_good <= good;
    hold_cand_start <= start;
    hold_cand_recovered <= recovered;
    do @(posedge clk); while (!hold_cand_ready);
    hold_cand_valid <= 1'b0;
  endtask

  // Hold could not keep the shadow with this handle.
  task automatic lost(input logic [H_W-1:0] handle);
    hold_shadow_lost_valid <= 1'b1;
    hold_shadow_lost_handle <= handle;
    @(posedge clk);
    hold_shadow_lost_valid <= 1'b0;
  endtask

  task automatic channel_reset();
    clear_cycle = 0;
    chan_rst_valid <= 1'b1;
    @(posedge clk);
    chan_rst_valid <= 1'b0;
    settle();
    if (clear_cycle == 0) fail("channel reset did not end");
  endtask

  task automatic settle();
    repeat (16) @(posedge clk);
  endtask

  // EXPECTATIONS
  logic [H_W-1:0] dec_handle;  // handle of the decision last checked
  logic [H_W-1:0] dec_winner;
  logic [15:0] dec_count;


  task automatic expect_dec(input int line, input logic [1:0] action, input longint unsigned seq,
                            input int skip = 0, input logic [2:0] flags = 3'b000);
    dec_t d;
    if (decs[line].size() == 0) begin
      fail($sformatf("line %0d: no decision", line));
      return;
    end
    d = decs[line].pop_front();
    dec_handle = d.handle;
    if (d.action != action || d.seq != seq || d.skip != 16'(skip) || d.flags != flags)
      fail($sformatf("line %0d: decision %0d seq %0d skip %0d flags %b, expected %0d %0d %0d %b",
                     line, d.action, d.seq, d.skip, d.flags, action, seq, skip, flags));
    dec_winner = d.winner;
    dec_count = d.count;
  endtask

  task automatic expect_grant(input logic [1:0] action, input longint unsigned seq = 0,
                              input int skip = 0, input logic [2:0] flags = 3'b000,
                              input bit check_fields = 1'b1);
    dec_t d;
    if (grants.size() == 0) begin
      fail("no grant");
      return;
    end
    d = grants.pop_front();
    dec_winner = d.winner;
    if (d.action != action || (check_fields && (d.seq != seq || d.skip != 16'(skip) ||
                                                d.flags != flags)))
      fail($sformatf("grant %0d seq %0d skip %0d flags %b, expected %0d %0d %0d %b", d.action,
                     d.seq, d.skip, d.flags, action, seq, skip, flags));
  endtask

  task automatic expect_res(input int source, input bit bad, input logic [H_W-1:0] handle);
    res_t r;
    if (results[source].size() == 0) begin
      fail($sformatf("source %0d: no check result", source));
      return;
    end
    r = results[source].pop_front();
    if (r.bad != bad || r.handle != handle)
      fail($sformatf("source %0d: result bad %0d handle %0d, expected %0d %0d", source, r.bad,
                     r.handle, bad, handle));
  endtask

  task automatic expect_e(input longint unsigned value);
    hold_exp_channel <= 6'd0;
    @(posedge clk);
    @(posedge clk);
    if (arb_exp_value != value) fail($sformatf("E is %0d, expected %0d", arb_exp_value, value));
  endtask

  task automatic expect_empty();
    for (int l = 0; l < L; l++)
      if (decs[l].size() != 0) fail($sformatf("line %0d: %0d decisions left", l, decs[l].size()));
    if (grants.size() != 0) fail($sformatf("%0d grants left", grants.size()));
    for (int g = 0; g < S; g++)
      if (results[g].size() != 0)
        fail($sformatf("source %0d: %0d check results left", g, results[g].size()));
  endtask


  initial begin
    logic [H_W-1:0] h_a;
    logic [H_W-1:0] h_b;
    logic [H_W-1:0] h_new[3];
    int drops;
    int dups;
    int switches;
    int olds;
    rst_n = 1'b0;
    clear = 1'b0;
    quiesce = 1'b0;
    errors = 0;
    rx_hdr_valid = '0;
    rx_hdr_kind = '0;
    rx_hdr_channel = '0;
    rx_hdr_session = '0;
    rx_hdr_seq = '0;
    rx_hdr_count = '0;
    rx_hdr_time = '0;
    rx_hdr_tag = '0;
    rx_fc_valid = '0;
    rx_fc_bad = '0;
    rx_fc_tag = '0;
    fix_hdr_valid = 1'b0;
    fix_hdr_channel = '0;
    fix_hdr_seq = '0;
    fix_hdr_count = '0;
    hold_hdl_valid = '0;
    hold_hdl_handle = '0;
    hdl_block = '0;
    next_handle = 10'd16;
    hold_cand_valid = 1'b0;
    hold_cand_release = 1'b0;
    hold_cand_channel = '0;
    hold_cand_handle = '0;
    hold_cand_seq = '0;
    hold_cand_count = '0;
    hold_cand_index = '0;
    hold_cand_good = 1'b0;
    hold_cand_start = 1'b0;
    hold_cand_recovered = 1'b0;
    hold_exp_channel = '0;
    hold_chan_busy = '0;
    hold_shadow_lost_valid = 1'b0;
    hold_shadow_lost_handle = '0;
    chan_rst_valid = 1'b0;
    done_stop = 1'b0;
    clear_cycle = 0;
    msg_admit_valid = '0;
    msg_admit_divert = '0;
    msg_admit_index = '0;
    msg_admit_channel = '0;
    msg_admit_follow = '0;
    msg_done_valid = '0;
    msg_done_channel = '0;
    wake_seen = '0;
    for (int m = 0; m < 6; m++) divert_index[m] = -1;
    for (int l = 0; l < L; l++) tags[l] = 4'd0;
    for (int e = 0; e < HFH_AM_EV_N; e++) ev_total[e] = 0;
    chan_prof = '0;
    prof = '0;
    prof[HFH_PF_SEQ_W+:4] = 4'd8;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (4) @(posedge clk);

    // 1. First packet, a held packet beyond E, the packet between, and the held one offered.
    header(0, 100, 10, 0);
    settle();
    expect_dec(0, DIRECT, 100, 0, 3'b010);
    h_a = dec_handle;
    expect_res(0, 1'b0, h_a);
    header(0, 120, 10);
    settle();
    expect_dec(0, HOLD, 120);
    h_a = dec_handle;
    check(0, 1'b0);
    settle();
    expect_res(0, 1'b0, h_a);
    header(1, 110, 10);
    settle();
    expect_dec(1, DIRECT, 110);
    check(1, 1'b0);
    settle();
    expect_res(1, 1'b0, dec_handle);
    offer(h_a, 120, 10);
    settle();
    expect_grant(DIRECT, 120, 0);
    expect_e(130);

    // 2. A range release moves E with the gap flag, and a stale release is discarded.
    offer(10'd0, 140, 0, 0, 1'b1, 1'b1);
    settle();
    expect_grant(DIRECT, 0, 0, 3'b000, 1'b0);
    expect_e(140);
    offer(10'd0, 135, 0, 0, 1'b1, 1'b1);
    settle();
    expect_grant(DISCARD, 0, 0, 3'b000, 1'b0);
    header(0, 140, 5, 0);
    settle();
    expect_dec(0, DIRECT, 140, 0, 3'b001);
    expect_res(0, 1'b0, dec_handle);

    // 3. An offer behind E is discarded and counts a duplicate, a partial one goes direct
    // with its skip counted from message 0.
    offer(10'd900, 130, 10);
    settle();
    expect_grant(DISCARD, 0, 0, 3'b000, 1'b0);
    offer(10'd901, 143, 5, 3, 1'b1, 1'b0, 1'b1);
    settle();
    expect_grant(DIRECT, 145, 5, 3'b100);
    expect_e(148);

    // 4. A held packet offered with its check open becomes the pending winner, and its bad
    // check moves E back.
    header(1, 148, 4);
    settle();
    expect_dec(1, DIRECT, 148);
    h_b = dec_handle;
    header(0, 152, 4);
    settle();
    expect_dec(0, HOLD, 152);
    h_a = dec_handle;
    check(1, 1'b0);
    settle();
    expect_res(1, 1'b0, h_b);
    offer(h_a, 152, 4, 0, 1'b0);
    settle();
    expect_grant(DIRECT, 152, 0);
    expect_e(156);
    header(1, 152, 4);
    settle();
    expect_dec(1, SHADOW, 152);
    if (dec_winner != h_a) fail($sformatf("shadow names winner %0d, not %0d", dec_winner, h_a));
    h_b = dec_handle;
    check(1, 1'b0);
    check(0, 1'b1);
    settle();
    expect_res(1, 1'b0, h_b);
    expect_res(0, 1'b1, h_a);
    expect_e(152);

    // 5. An open-check offer whose check comes in its decision cycle is held.
    header(1, 152, 4);
    settle();
    expect_dec(1, DIRECT, 152);
    h_b = dec_handle;
    header(0, 156, 4);
    settle();
    expect_dec(0, HOLD, 156);
    h_a = dec_handle;
    check(1, 1'b0);
    settle();
    expect_res(1, 1'b0, h_b);
    fork
      offer(h_a, 156, 4, 0, 1'b0);
      check(0, 1'b0);
    join
    settle();
    expect_grant(HOLD, 0, 0, 3'b000, 1'b0);
    expect_res(0, 1'b0, h_a);

    // 6. A source without a ready handle discards and counts HOLD_DROP.
    hdl_block[2] = 1'b1;
    repeat (4) @(posedge clk);
    drops = ev_total[HFH_AM_EV_HOLD_DROP];
    header(2, 156, 4);
    settle();
    expect_dec(2, DISCARD, 156);
    if (ev_total[HFH_AM_EV_HOLD_DROP] != drops + 1) fail("no HOLD_DROP without a handle");
    hdl_block[2] = 1'b0;
    check(2, 1'b0);
    settle();

    // 7. A diversion moves E back to s + index.
    header(0, 156, 8, 0);
    divert_index[0] = 3;
    settle();
    expect_dec(0, DIRECT, 156);
    expect_res(0, 1'b0, dec_handle);
    settle();
    expect_e(159);

    // 8. A rebuilt header and a candidate wait together: the rebuilt one goes first, and the
    // candidate is held while the rebuilt packet is in the fix lane.
    fork
      begin
        fix_hdr_valid <= 1'b1;
        fix_hdr_seq <= 159;
        fix_hdr_count <= 16'd2;
        do @(posedge clk); while (!fix_hdr_ready);
        fix_hdr_valid <= 1'b0;
      end
      offer(10'd902, 161, 3);
    join
    settle();
    if (fix_decs.size() != 1 || fix_decs[0].action != DIRECT)
      fail($sformatf("rebuilt packet not direct (%0d decisions, action %0d)", fix_decs.size(),
                     fix_decs.size() > 0 ? fix_decs[0].action : 2'd0));
    else if (grants.size() != 1 || grants[0].cycle <= fix_decs[0].cycle)
      fail("candidate not granted after the rebuilt packet");
    expect_grant(HOLD, 0, 0, 3'b000, 1'b0);
    expect_res(4, 1'b0, fix_decs[0].handle);
    void'(fix_decs.pop_front());
    expect_e(161);
    offer(10'd902, 161, 3);
    settle();
    expect_grant(DIRECT, 161, 0);
    expect_e(164);

    // 9. A shadow freed by its winner's good check counts a duplicate.
    dups = ev_total[HFH_AM_EV_DUPLICATE];
    header(0, 164, 4);
    header(1, 164, 4);
    settle();
    expect_dec(0, DIRECT, 164);
    h_a = dec_handle;
    expect_dec(1, SHADOW, 164);
    if (dec_winner != h_a) fail("shadow does not name the line A winner");
    h_b = dec_handle;
    check(1, 1'b0);
    check(0, 1'b0);
    settle();
    expect_res(1, 1'b0, h_b);
    expect_res(0, 1'b0, h_a);
    if (ev_total[HFH_AM_EV_DUPLICATE] != dups + 1)
      fail($sformatf("%0d duplicates counted, expected 1", ev_total[HFH_AM_EV_DUPLICATE] - dups));

    // 10. Heartbeat and end of session beyond E are held with count 0 and never move E,
    // whether or not hold keeps packets of the channel.
    hold_chan_busy[0] = 1'b1;
    header(2, 180, 0, 0, HFH_KIND_HEARTBEAT);
    header(3, 185, 16'hFFFF, 0, HFH_KIND_EOS);
    settle();
    expect_dec(2, HOLD, 180);
    if (dec_count != 16'd0) fail("held heartbeat has a count");
    expect_res(2, 1'b0, dec_handle);
    expect_dec(3, HOLD, 185, 0, 3'b100);
    if (dec_count != 16'd0) fail("held end of session has a count");
    expect_res(3, 1'b0, dec_handle);
    expect_e(168);
    hold_chan_busy[0] = 1'b0;
    header(2, 170, 0, 0, HFH_KIND_HEARTBEAT);
    settle();
    expect_dec(2, HOLD, 170);
    if (dec_count != 16'd0) fail("held heartbeat has a count");
    expect_res(2, 1'b0, dec_handle);
    expect_e(168);

    // 11. An offer without messages beyond E is held and leaves E, and the release of the
    // range before it moves E with the gap flag.
    offer(10'd903, 175, 0);
    settle();
    expect_grant(HOLD, 0, 0, 3'b000, 1'b0);
    expect_e(168);
    offer(10'd0, 175, 0, 0, 1'b1, 1'b1);
    settle();
    expect_grant(DIRECT, 0, 0, 3'b000, 1'b0);
    expect_e(175);
    header(0, 175, 2, 0);
    settle();
    expect_dec(0, DIRECT, 175, 0, 3'b001);
    expect_res(0, 1'b0, dec_handle);

    // 12. A new session is held, switched on its first good check and started by hold.
    switches = ev_total[HFH_AM_EV_SESSION];
    olds = ev_total[HFH_AM_EV_OLD_SESSION];
    header(0, 5, 3, -1, 3'd0, 80'h2);
    header(1, 8, 2, -1, 3'd0, 80'h2);
    header(2, 9, 1, -1, 3'd0, 80'h3);
    settle();
    expect_dec(0, HOLD, 5, 0, 3'b010);
    h_new[0] = dec_handle;
    expect_dec(1, HOLD, 8, 0, 3'b010);
    h_new[1] = dec_handle;
    expect_dec(2, DISCARD, 9);
    if (ev_total[HFH_AM_EV_SESSION] != switches + 1) fail("a held new session is not counted once");
    check(0, 1'b0);
    check(1, 1'b0);
    check(2, 1'b0);
    settle();
    expect_res(0, 1'b0, h_new[0]);
    expect_res(1, 1'b0, h_new[1]);
    header(3, 177, 2, -1, 3'd0, 80'h1);
    header(3, 10, 2, -1, 3'd0, 80'h2);
    settle();
    expect_dec(3, DISCARD, 177, 0, 3'b100);
    expect_dec(3, HOLD, 10, 0, 3'b110);
    h_new[2] = dec_handle;
    check(3, 1'b0);
    settle();
    expect_res(3, 1'b0, h_new[2]);
    if (ev_total[HFH_AM_EV_OLD_SESSION] != olds + 2) fail("third or old session not dropped");
    expect_e(177);
    offer(h_new[0], 5, 3, 0, 1'b1, 1'b0, 1'b0, 1'b1);
    settle();
    expect_grant(DIRECT, 5, 0, 3'b010);
    expect_e(8);
    offer(h_new[1], 8, 2);
    settle();
    expect_grant(DIRECT, 8, 0);
    offer(h_new[2], 10, 2, 0, 1'b1, 1'b0, 1'b1);
    settle();
    expect_grant(DIRECT, 10, 0, 3'b100);
    header(0, 12, 3, 0, 3'd0, 80'h2);
    settle();
    expect_dec(0, DIRECT, 12);
    expect_res(0, 1'b0, dec_handle);

    // 13. A waiting session whose only packet fails is dropped, and is new again later.
    switches = ev_total[HFH_AM_EV_SESSION];
    header(1, 50, 2, -1, 3'd0, 80'h3);
    settle();
    expect_dec(1, HOLD, 50, 0, 3'b010);
    check(1, 1'b1);
    settle();
    expect_res(1, 1'b1, dec_handle);
    header(1, 52, 2, -1, 3'd0, 80'h3);
    settle();
    expect_dec(1, HOLD, 52, 0, 3'b010);
    check(1, 1'b1);
    settle();
    expect_res(1, 1'b1, dec_handle);
    if (ev_total[HFH_AM_EV_SESSION] != switches + 2) fail("dropped wait not started again");
    header(2, 15, 2, 0, 3'd0, 80'h2);
    settle();
    expect_dec(2, DIRECT, 15);
    expect_res(2, 1'b0, dec_handle);

    settle();
    expect_empty();
    if (wake_seen[0] != 1'b1) fail("no wake-up of channel 0");
    if (live_handles.size() == 0) fail("no handle taken");
    for (int l = 0; l < L; l++) chks[l].delete();

    // 14. A diverted winner that fails cancels only what its lane took, and E returns to d.
    header(0, 17, 6, -1, 3'd0, 80'h2);
    divert_index[0] = 2;
    settle();
    expect_dec(0, DIRECT, 17);
    h_a = dec_handle;
    expect_e(19);
    check(0, 1'b1);
    settle();
    expect_res(0, 1'b1, h_a);
    if (chks[0].size() != 1 || !chks[0][0].bad || chks[0][0].first != 17 || chks[0][0].last != 19)
      fail("cancel of the diverted winner is not [17, 19)");
    expect_e(17);

    // 15. With 255 packets of the channel in the lanes the next in-order packet is held.
    done_stop = 1'b1;
    for (int n = 0; n < 255; n++) begin
      header(0, 64'(17 + n), 1, 0, 3'd0, 80'h2);
      repeat (2) @(posedge clk);
    end
    header(0, 272, 1, 0, 3'd0, 80'h2);
    settle();
    for (int n = 0; n < 255; n++) begin
      expect_dec(0, DIRECT, 64'(17 + n));
      expect_res(0, 1'b0, dec_handle);
    end
    expect_dec(0, HOLD, 272);
    expect_res(0, 1'b0, dec_handle);
    done_stop = 1'b0;
    repeat (300) @(posedge clk);

    // 16. A channel reset waits for the check of a held packet of the channel.
    header(1, 300, 2, -1, 3'd0, 80'h2);
    settle();
    expect_dec(1, HOLD, 300);
    clear_cycle = 0;
    chan_rst_valid <= 1'b1;
    @(posedge clk);
    chan_rst_valid <= 1'b0;
    settle();
    if (clear_cycle != 0) fail("channel reset ended with a kept packet's check open");
    check(1, 1'b0);
    settle();
    if (clear_cycle == 0) fail("channel reset did not end");
    else if (results[1].size() != 0 && results[1][0].cycle >= clear_cycle)
      fail("check result of a held packet after its channel's clear");
    expect_res(1, 1'b0, dec_handle);

    for (int l = 0; l < L; l++) chks[l].delete();
    settle();
    expect_empty();

    // 17. A first packet fails after hold lost its open shadow: no promotion, and the next
    // packet is a first packet again.
    header(0, 400, 4);
    header(1, 400, 4);
    settle();
    expect_dec(0, DIRECT, 400, 0, 3'b010);
    h_a = dec_handle;
    expect_dec(1, SHADOW, 400);
    h_b = dec_handle;
    if (dec_winner != h_a) fail($sformatf("shadow names winner %0d, not %0d", dec_winner, h_a));
    lost(h_b);
    check(0, 1'b1);
    check(1, 1'b0);
    settle();
    expect_res(0, 1'b1, h_a);
    expect_res(1, 1'b0, h_b);
    header(2, 404, 2, 0);
    settle();
    expect_dec(2, DIRECT, 404, 0, 3'b010);
    expect_res(2, 1'b0, dec_handle);
    settle();
    for (int l = 0; l < L; l++) chks[l].delete();
    channel_reset();

    // 18. A shadow that passed with its header is promoted, then reported lost: the
    // promotion ends, its channel wakes, and the packet held behind it is discarded.
    header(0, 500, 4);
    header(1, 500, 4, 0);
    header(2, 504, 2);
    settle();
    expect_dec(0, DIRECT, 500, 0, 3'b010);
    h_a = dec_handle;
    expect_dec(1, SHADOW, 500);
    h_b = dec_handle;
    expect_res(1, 1'b0, h_b);
    expect_dec(2, HOLD, 504);
    h_new[0] = dec_handle;
    check(2, 1'b0);
    check(0, 1'b1);
    settle();
    expect_res(2, 1'b0, h_new[0]);
    expect_res(0, 1'b1, h_a);
    wake_seen <= '0;
    lost(h_b);
    settle();
    if (wake_seen[0] != 1'b1) fail("no wake-up after a promoted shadow was lost");
    offer(h_new[0], 504, 2);
    settle();
    expect_grant(DISCARD, 0, 0, 3'b000, 1'b0);
    header(3, 506, 2, 0);
    settle();
    expect_dec(3, DIRECT, 506, 0, 3'b110);
    expect_res(3, 1'b0, dec_handle);
    settle();
    for (int l = 0; l < L; l++) chks[l].delete();
    channel_reset();

    // 19. A promoted shadow with its check open holds the grant back until it is reported
    // lost, which returns the channel to no state. Its check still goes to hold.
    header(0, 600, 4);
    header(1, 600, 4);
    settle();
    expect_dec(0, DIRECT, 600, 0, 3'b010);
    h_a = dec_handle;
    expect_dec(1, SHADOW, 600);
    h_b = dec_handle;
    check(0, 1'b1);
    settle();
    expect_res(0, 1'b1, h_a);
    lost(h_b);
    settle();
    header(2, 610, 2, 0);
    settle();
    expect_dec(2, DIRECT, 610, 0, 3'b010);
    expect_res(2, 1'b0, dec_handle);
    check(1, 1'b0);
    settle();
    expect_res(1, 1'b0, h_b);
    settle();
    for (int l = 0; l < L; l++) chks[l].delete();
    channel_reset();

    // 20. A shadow that passed while its winner is pending is reported lost, so the
    // winner's bad check finds no shadow and starts no promotion.
    header(0, 700, 4);
    header(1, 700, 4, 0);
    settle();
    expect_dec(0, DIRECT, 700, 0, 3'b010);
    h_a = dec_handle;
    expect_dec(1, SHADOW, 700);
    h_b = dec_handle;
    expect_res(1, 1'b0, h_b);
    lost(h_b);
    check(0, 1'b1);
    settle();
    expect_res(0, 1'b1, h_a);
    header(2, 702, 2, 0);
    settle();
    expect_dec(2, DIRECT, 702, 0, 3'b010);
    expect_res(2, 1'b0, dec_handle);
    settle();
    for (int l = 0; l < L; l++) chks[l].delete();
    expect_empty();
    if (errors == 0) $display("PASS arb_smoke");
    else $display("FAIL arb_smoke: %0d errors", errors);
    $finish;
  end

endmodule
