// Designer smoke test of hfh_hold with a small arbiter and hold-lane model.
module tb_hold_smoke;

  /* verilator lint_off UNUSEDPARAM */
  `include "hfh_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int S = 5;
  localparam int L = 4;
  localparam int H_W = 10;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic rst_n;
  logic clear;

  // SOURCES
  logic [S-1:0] src_beat_valid;
  logic [S*64-1:0] src_beat_data;
  logic [S*8-1:0] src_beat_keep;
  logic [S-1:0] src_beat_first;
  logic [S-1:0] src_beat_last;
  wire fix_beat_ready;

  // DECISIONS AND CHECKS
  logic [L-1:0] arb_dec_valid;
  logic [L*2-1:0] arb_dec_action;
  logic [L*H_W-1:0] arb_dec_handle;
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
  logic [L*H_W-1:0] arb_dec_winner;
  logic [S-1:0] arb_res_valid;
  logic [S-1:0] arb_res_bad;
  logic [S*H_W-1:0] arb_res_handle;
  wire [S-1:0] hold_hdl_valid;
  wire [S*H_W-1:0] hold_hdl_handle;

  // CANDIDATES AND GRANTS
  wire hold_cand_valid;
  logic hold_cand_ready;
  wire hold_cand_release;
  wire [5:0] hold_cand_channel;
  wire [H_W-1:0] hold_cand_handle;
  wire [63:0] hold_cand_seq;
  wire [15:0] hold_cand_count;
  wire [15:0] hold_cand_index;
  wire hold_cand_good;
  wire hold_cand_start;
  wire hold_cand_recovered;
  logic arb_grant_valid;
  logic [1:0] arb_grant_action;
  logic [H_W-1:0] arb_grant_handle;
  logic [63:0] arb_grant_seq;
  logic [15:0] arb_grant_skip;
  logic [2:0] arb_grant_flags;
  logic [H_W-1:0] arb_grant_winner;
  wire [5:0] hold_exp_channel;
  logic [63:0] arb_exp_value;
  wire [63:0] arb_wake;
  logic arb_chan_clear_valid;
  logic [5:0] arb_chan_clear_channel;

  // HOLD LANE
  wire [5:0] msg_admit_valid;
  wire [5:0] msg_admit_divert;
  wire [6*16-1:0] msg_admit_index;
  logic [6*6-1:0] msg_admit_channel;
  logic [4:0] line_admit_valid;
  logic [4:0] line_admit_divert;
  logic [5*16-1:0] line_admit_index;
  logic admit5_valid;

  assign msg_admit_valid = {admit5_valid, line_admit_valid};
  assign msg_admit_divert = {1'b0, line_admit_divert};
  assign msg_admit_index = {16'd0, line_admit_index};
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

  // SUSPECT ROWS, RANGES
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
  wire [HFH_FX_EV_N*3-1:0] hold_event;
  wire hold_shadow_lost_valid;
  wire [9:0] hold_shadow_lost_handle;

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
      .arb_dec_first({L{1'b0}}),
      .fix_dec_valid(1'b0),
      .fix_dec_action(2'd0),
      .fix_dec_handle('0),
      .fix_dec_channel('0),
      .fix_dec_seq('0),
      .fix_dec_skip('0),
      .fix_dec_count('0),
      .fix_dec_plen('0),
      .fix_dec_poff('0),
      .fix_dec_moff('0),
      .fix_dec_lenfmt('0),
      .fix_dec_seqw('0),
      .fix_dec_time('0),
      .fix_dec_flags('0),
      .fix_dec_winner('0),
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
      .sus_wr_row('0),
      .sus_wr_data('0),
      .sus_wr_last(1'b0),
      .sus_done_valid(sus_done_valid),
      .sus_done_row(sus_done_row),
      .sus_done_ok(sus_done_ok),
      .sus_free_valid(1'b0),
      .sus_free_row('0),
      .sus_rd_valid(1'b0),
      .sus_rd_ready(sus_rd_ready),
      .sus_rd_row('0),
      .sus_rd_word('0),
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
      .hold_shadow_lost_valid(hold_shadow_lost_valid),
      .hold_shadow_lost_handle(hold_shadow_lost_handle),
      .hold_shadow_lost_channel()
  );

  // ARBITER MODEL
  // E per channel, a two-cycle answer to each candidate, a wake on every E write.
  longint unsigned expect_seq[64];
  int cycle;
  int errors;
  logic cand_pending;
  int cand_age;
  logic cand_release;
  logic [5:0] cand_channel;
  logic [H_W-1:0] cand_handle;
  longint unsigned cand_seq;
  int cand_count;
  int cand_index;
  longint unsigned released[$];
  logic task_wake;
  logic [63:0] model_wake;
  bit model_shadow;  // answer SHADOW to every packet offer
  logic cand_start;
  int starts_seen;

  assign arb_wake = model_wake | {63'd0, task_wake};

  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
    arb_exp_value <= expect_seq[hold_exp_channel];
    arb_grant_valid <= 1'b0;
    model_wake <= '0;
    if (rst_n && hold_cand_valid && hold_cand_ready) begin
      cand_pending <= 1'b1;
      cand_age <= 0;
      cand_release <= hold_cand_release;
      cand_channel <= hold_cand_channel;
      cand_handle <= hold_cand_handle;
      cand_seq <= hold_cand_seq;
      cand_count <= hold_cand_count;
      cand_index <= hold_cand_index;
      cand_start <= hold_cand_start;
      starts_seen <= starts_seen + int'(hold_cand_start);
    end else if (cand_pending) begin
      cand_age <= cand_age + 1;
      if (cand_age == 0) begin
        cand_pending <= 1'b0;
        arb_grant_valid <= 1'b1;
        arb_grant_handle <= cand_handle;
        arb_grant_flags <= 3'd0;
        arb_grant_winner <= '0;
        arb_grant_seq <= expect_seq[cand_channel];
        arb_grant_skip <= 16'(cand_index + (expect_seq[cand_channel] - cand_seq));
        if (!cand_release && cand_start) begin
          arb_grant_action <= HFH_ACT_DIRECT;
          arb_grant_flags <= 3'b010;
          arb_grant_skip <= 16'(cand_index);
          arb_grant_seq <= cand_seq;
          expect_seq[cand_channel] <= cand_seq + cand_count;
          model_wake[cand_channel] <= 1'b1;
          $display("%0d: session start of channel %0d at %0d", cycle, cand_channel, cand_seq);
        end else if (!cand_release && model_shadow) begin
          arb_grant_action <= HFH_ACT_SHADOW;
        end else if (cand_release) begin
          arb_grant_action <= HFH_ACT_DIRECT;
          expect_seq[cand_channel] <= cand_seq;
          model_wake[cand_channel] <= 1'b1;
          $display("%0d: release of channel %0d, E %0d -> %0d", cycle, cand_channel,
                   expect_seq[cand_channel], cand_seq);
        end else if (cand_seq + cand_count <= expect_seq[cand_channel]) begin
          arb_grant_action <= HFH_ACT_DISCARD;
        end else if (cand_seq <= expect_seq[cand_channel]) begin
          arb_grant_action <= HFH_ACT_DIRECT;
          expect_seq[cand_channel] <= cand_seq + cand_count;
          model_wake[cand_channel] <= 1'b1;
          released.push_back(expect_seq[cand_channel]);
        end else begin
          arb_grant_action <= HFH_ACT_HOLD;
        end
      end
    end
  end

  // HOLD LANE MODEL
  // Every beat is taken, and the admission report follows the last beat.
  int dec_seen;
  longint unsigned dec_seqs[$];

  always_ff @(posedge clk) begin
    admit5_valid <= 1'b0;
    if (rst_n && hold_dec_valid) begin
      dec_seqs.push_back(hold_dec_seq);
      $display("%0d: hold lane decision seq %0d skip %0d count %0d", cycle, hold_dec_seq,
               hold_dec_skip, hold_dec_count);
    end
    if (rst_n && hold_beat_valid && hold_beat_ready && hold_beat_last) begin
      admit5_valid <= 1'b1;
    end
    if (rst_n && rng_valid) begin
      $display("%0d: range kind %0d channel %0d slot %0d [%0d, %0d)", cycle, rng_kind,
               rng_channel, rng_slot, rng_first, rng_end);
    end
  end

  // SHADOW REPORTS
  // The smoke tests never fill the store, so no shadow may be reported lost.
  int lost_seen = 0;

  always_ff @(posedge clk) begin
    if (rst_n && hold_shadow_lost_valid) begin
      lost_seen <= lost_seen + 1;
      $display("FAIL shadow handle %0d reported lost", hold_shadow_lost_handle);
    end
  end

  // CHECKS ON THE HOLD LANE, FORCED RELEASES
  int chk_seen;
  int chk_bad_seen;
  int force_seen;

  always_ff @(posedge clk) begin
    if (rst_n && hold_chk_valid) begin
      chk_seen <= chk_seen + 1;
      chk_bad_seen <= chk_bad_seen + int'(hold_chk_bad);
      $display("%0d: hold lane check bad %0d [%0d, %0d)", cycle, hold_chk_bad, hold_chk_first,
               hold_chk_end);
    end
    if (rst_n && rng_force_valid) begin
      force_seen <= force_seen + 1;
      $display("%0d: forced release of channel %0d", cycle, rng_force_channel);
    end
  end

  // GAP MODEL
  // A real range is released 20 cycles after it is reported.
  int rel_at;
  logic [1:0] rel_slot;
  bit gap_enable;
  int rel_delay;
  logic [5:0] rel_channel;
  logic [5:0] sweep_channel;
  int rnd_tick;
  int manual_req;
  int manual_ack;

  always_ff @(posedge clk) begin
    gap_rel_valid <= 1'b0;
    rnd_tick <= rnd_tick == 299 ? 0 : rnd_tick + 1;
    if (rst_n && rng_valid && rng_kind == HFH_RNG_REAL && gap_enable) begin
      rel_at <= cycle + rel_delay;
      rel_slot <= rng_slot;
      rel_channel <= rng_channel;
    end
    if (manual_req != manual_ack) begin
      gap_rel_valid <= 1'b1;
      gap_rel_channel <= 6'd0;
      gap_rel_slot <= 2'd0;
      manual_ack <= manual_req;
    end else if (rel_at != 0 && cycle == rel_at) begin
      gap_rel_valid <= 1'b1;
      gap_rel_channel <= rel_channel;
      gap_rel_slot <= rel_slot;
      rel_at <= 0;
    end else if (random_mode && rnd_tick == 0) begin
      // Ranges whose timer was overwritten are released by a slow sweep.
      gap_rel_valid <= 1'b1;
      gap_rel_channel <= sweep_channel;
      gap_rel_slot <= 2'd3;
      sweep_channel <= sweep_channel + 6'd1 == 6'(RCH) ? 6'd0 : sweep_channel + 6'd1;
    end
  end

  // STIMULUS
  logic [H_W-1:0] last_handle[5];

  task automatic packet(input int line, input longint unsigned seq, input int count, input bit bad,
                        input int check_delay = 0, input bit direct = 0, input int divert = -1,
                        input bit shadow = 0, input logic [H_W-1:0] winner = '0,
                        input bit new_session = 0, input bit no_check = 0);
    logic [H_W-1:0] handle;
    handle = hold_hdl_handle[line*H_W+:H_W];
    last_handle[line] = handle;
    if (direct) begin
      expect_seq[0] = seq + 64'(count);
    end
    @(posedge clk);
    src_beat_valid[line] <= 1'b1;
    src_beat_first[line] <= 1'b1;
    src_beat_last[line] <= 1'b0;
    src_beat_keep[line*8+:8] <= 8'hff;
    src_beat_data[line*64+:64] <= seq;
    arb_dec_valid[line] <= 1'b1;
    arb_dec_action[line*2+:2] <= direct ? HFH_ACT_DIRECT : shadow ? HFH_ACT_SHADOW : HFH_ACT_HOLD;
    arb_dec_handle[line*H_W+:H_W] <= handle;
    arb_dec_channel[line*6+:6] <= 6'd0;
    arb_dec_seq[line*64+:64] <= seq;
    arb_dec_skip[line*16+:16] <= 16'd0;
    arb_dec_count[line*16+:16] <= 16'(count);
    arb_dec_plen[line*11+:11] <= 11'd16;
    arb_dec_poff[line*3+:3] <= 3'd0;
    arb_dec_moff[line*8+:8] <= 8'd0;
    arb_dec_lenfmt[line*4+:4] <= 4'd1;
    arb_dec_seqw[line*4+:4] <= 4'd8;
    arb_dec_time[line*64+:64] <= 64'(cycle);
    arb_dec_flags[line*3+:3] <= {1'b0, new_session, 1'b0};
    arb_dec_winner[line*H_W+:H_W] <= winner;
    @(posedge clk);
    arb_dec_valid[line] <= 1'b0;
    src_beat_first[line] <= 1'b0;
    src_beat_last[line] <= 1'b1;
    src_beat_data[line*64+:64] <= ~seq;
    @(posedge clk);
    src_beat_valid[line] <= 1'b0;
    src_beat_last[line] <= 1'b0;
    if (direct) begin
      // The lane reports its admission; a diversion moves E back to s + index.
      line_admit_valid[line] <= 1'b1;
      line_admit_divert[line] <= divert >= 0;
      line_admit_index[line*16+:16] <= divert >= 0 ? 16'(divert) : 16'(count);
      if (divert >= 0) begin
        expect_seq[0] = seq + 64'(divert);
        task_wake <= 1'b1;
      end
      @(posedge clk);
      line_admit_valid[line] <= 1'b0;
      task_wake <= 1'b0;
    end
    repeat (check_delay) @(posedge clk);
    arb_res_valid[line] <= !no_check;
    arb_res_bad[line] <= bad;
    arb_res_handle[line*H_W+:H_W] <= handle;
    if (direct && bad) begin
      // A failed winner returns E to d.
      expect_seq[0] = seq;
    end
    @(posedge clk);
    arb_res_valid[line] <= 1'b0;
    repeat (30) @(posedge clk);
  endtask

  // RANDOM TRAFFIC
  // Eight channels, two lines that each drop and corrupt some copies. Every copy is held, so
  // E moves only through hold grants and gap releases.
  localparam int RCH = 8;
  localparam int RPKT = 40;
  longint unsigned feed_seq[RCH][RPKT];
  int feed_count[RCH][RPKT];
  longint unsigned delivered_end[RCH];
  int order_errors;
  int rstate;

  function automatic int rnd(int n);
    rstate = rstate * 1103515245 + 12345;
    return ((rstate >>> 8) & 32'h7fff_ffff) % n;
  endfunction

  task automatic held_packet(input int line, input int ch, input longint unsigned seq,
                             input int count, input bit bad);
    logic [H_W-1:0] handle;
    handle = hold_hdl_handle[line*H_W+:H_W];
    @(posedge clk);
    src_beat_valid[line] <= 1'b1;
    src_beat_first[line] <= 1'b1;
    src_beat_last[line] <= 1'b0;
    src_beat_keep[line*8+:8] <= 8'hff;
    src_beat_data[line*64+:64] <= seq;
    arb_dec_valid[line] <= 1'b1;
    arb_dec_action[line*2+:2] <= HFH_ACT_HOLD;
    arb_dec_handle[line*H_W+:H_W] <= handle;
    arb_dec_channel[line*6+:6] <= 6'(ch);
    arb_dec_seq[line*64+:64] <= seq;
    arb_dec_skip[line*16+:16] <= 16'd0;
    arb_dec_count[line*16+:16] <= 16'(count);
    arb_dec_plen[line*11+:11] <= 11'd16;
    arb_dec_poff[line*3+:3] <= 3'd0;
    arb_dec_moff[line*8+:8] <= 8'd0;
    arb_dec_lenfmt[line*4+:4] <= 4'd1;
    arb_dec_seqw[line*4+:4] <= 4'd8;
    arb_dec_time[line*64+:64] <= 64'(cycle);
    arb_dec_flags[line*3+:3] <= 3'd0;
    arb_dec_winner[line*H_W+:H_W] <= '0;
    @(posedge clk);
    arb_dec_valid[line] <= 1'b0;
    src_beat_first[line] <= 1'b0;
    repeat (rnd(6)) @(posedge clk);
    src_beat_last[line] <= 1'b1;
    src_beat_data[line*64+:64] <= ~seq;
    @(posedge clk);
    src_beat_valid[line] <= 1'b0;
    src_beat_last[line] <= 1'b0;
    repeat (rnd(3)) @(posedge clk);
    arb_res_valid[line] <= 1'b1;
    arb_res_bad[line] <= bad;
    arb_res_handle[line*H_W+:H_W] <= handle;
    @(posedge clk);
    arb_res_valid[line] <= 1'b0;
    repeat (8 + rnd(20)) @(posedge clk);
  endtask

  task automatic line_feed(input int line);
    int order[$];
    for (int k = 0; k < RPKT; k++) begin
      for (int ch = 0; ch < RCH; ch++) order.push_back(ch * RPKT + k);
    end
    foreach (order[i]) begin
      int ch;
      int k;
      ch = order[i] / RPKT;
      k  = order[i] % RPKT;
      if (rnd(100) < 15) continue;
      held_packet(line, ch, feed_seq[ch][k], feed_count[ch][k], rnd(100) < 5);
    end
  endtask

  // Hold lane order per channel: a decision never starts below the end of the last one.
  always_ff @(posedge clk) begin
    if (rst_n && hold_dec_valid && random_mode) begin
      if (hold_dec_seq < delivered_end[hold_dec_channel]) begin
        order_errors <= order_errors + 1;
        $display("%0d: FAIL channel %0d released %0d below %0d", cycle, hold_dec_channel,
                 hold_dec_seq, delivered_end[hold_dec_channel]);
      end
      delivered_end[hold_dec_channel] <= hold_dec_seq + 64'(hold_dec_count) -
          64'(hold_dec_skip);
    end
  end

  bit random_mode;

  task automatic random_traffic();
    random_mode = 1'b1;
    rel_delay = 200;
    for (int ch = 0; ch < RCH; ch++) begin
      longint unsigned next;
      next = 1000 + 64'(ch) * 5000;
      expect_seq[ch] = next;
      delivered_end[ch] = next;
      for (int k = 0; k < RPKT; k++) begin
        feed_seq[ch][k] = next;
        feed_count[ch][k] = 1 + rnd(3);
        next += 64'(feed_count[ch][k]);
      end
    end
    fork
      line_feed(0);
      line_feed(1);
    join
    repeat (6000) @(posedge clk);
    if (order_errors != 0) errors++;
    for (int ch = 0; ch < RCH; ch++) begin
      if (expect_seq[ch] != feed_seq[ch][RPKT-1] + 64'(feed_count[ch][RPKT-1]) &&
          expect_seq[ch] != feed_seq[ch][RPKT-1]) begin
        $display("FAIL channel %0d stopped at E %0d, feed ends at %0d", ch, expect_seq[ch],
                 feed_seq[ch][RPKT-1] + 64'(feed_count[ch][RPKT-1]));
        errors++;
      end
    end
  endtask

  initial begin
    rst_n = 1'b0;
    clear = 1'b0;
    cycle = 0;
    errors = 0;
    src_beat_valid = '0;
    src_beat_first = '0;
    src_beat_last = '0;
    src_beat_data = '0;
    src_beat_keep = '0;
    arb_dec_valid = '0;
    arb_res_valid = '0;
    arb_res_bad = '0;
    arb_res_handle = '0;
    hold_cand_ready = 1'b1;
    arb_grant_valid = 1'b0;
    model_shadow = 1'b0;
    cand_start = 1'b0;
    starts_seen = 0;
    model_wake = '0;
    task_wake = 1'b0;
    arb_chan_clear_valid = 1'b0;
    arb_chan_clear_channel = '0;
    line_admit_valid = '0;
    line_admit_divert = '0;
    line_admit_index = '0;
    msg_admit_channel = '0;
    admit5_valid = 1'b0;
    hold_beat_ready = 1'b1;
    gap_rel_valid = 1'b0;
    cand_pending = 1'b0;
    chk_seen = 0;
    chk_bad_seen = 0;
    force_seen = 0;
    rel_at = 0;
    gap_enable = 1'b1;
    manual_req = 0;
    manual_ack = 0;
    rel_delay = 20;
    rnd_tick = 1;
    sweep_channel = 0;
    random_mode = 1'b0;
    order_errors = 0;
    if (!$value$plusargs("seed=%d", rstate)) rstate = 7;
    for (int c = 0; c < 64; c++) expect_seq[c] = 100;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (4) @(posedge clk);

    if ($test$plusargs("random")) begin
      random_traffic();
      repeat (200) @(posedge clk);
      if (dut.u_handles.handles_free != 1019) begin
        $display("FAIL %0d handles free at the end, expected 1019", dut.u_handles.handles_free);
        errors++;
      end
      if (lost_seen != 0) errors++;
      $display("%s hold_smoke random, %0d hold lane decisions", errors == 0 ? "PASS" : "FAIL",
               dec_seqs.size());
      $finish;
    end

    // Two held packets out of order beyond E, then a bad one that must leave no trace.
    packet(0, 102, 1, 1'b0);
    packet(1, 101, 1, 1'b0);
    packet(0, 104, 1, 1'b1);
    repeat (400) @(posedge clk);

    // A held packet at E with its check open is offered at once and checked afterwards.
    packet(2, 103, 2, 1'b0, 40);
    repeat (100) @(posedge clk);
    // Every release gets one check result, and the three releases so far passed.
    if (chk_seen != 3 || chk_bad_seen != 0) begin
      $display("FAIL check results on the hold lane: %0d (bad %0d), expected three good",
               chk_seen, chk_bad_seen);
      errors++;
    end

    // Five ranges: the fifth packet is dropped and forces a release.
    gap_enable = 1'b0;
    packet(0, 110, 1, 1'b0);
    packet(1, 112, 1, 1'b0);
    packet(0, 114, 1, 1'b0);
    packet(1, 116, 1, 1'b0);
    packet(0, 118, 1, 1'b0);
    repeat (50) @(posedge clk);
    if (force_seen == 0) begin
      $display("FAIL no forced release for a fifth range");
      errors++;
    end

    // Channel reset frees every held packet.
    @(posedge clk);
    arb_chan_clear_valid <= 1'b1;
    arb_chan_clear_channel <= 6'd0;
    @(posedge clk);
    arb_chan_clear_valid <= 1'b0;
    rel_at = 0;
    repeat (200) @(posedge clk);
    if (dut.u_handles.handles_free != 1019) begin
      $display("FAIL %0d handles free after the channel reset, expected 1019",
               dut.u_handles.handles_free);
      errors++;
    end

    // Two segments joined by the packet between them, and a copy of held data.
    gap_enable = 1'b0;
    expect_seq[0] = 200;
    force_seen = 0;
    packet(0, 201, 1, 1'b0);
    packet(1, 203, 1, 1'b0);
    packet(0, 202, 1, 1'b0);
    packet(1, 201, 1, 1'b0);
    manual_req = manual_req + 1;
    gap_enable = 1'b1;
    repeat (200) @(posedge clk);
    if (expect_seq[0] != 204) begin
      $display("FAIL E is %0d after the joined segments, expected 204", expect_seq[0]);
      errors++;
    end

    // A direct packet that its lane diverts at message 2 is delivered from there on the hold
    // lane.
    packet(2, 204, 5, 1'b0, 3, 1'b1, 2);
    repeat (100) @(posedge clk);
    if (expect_seq[0] != 209 || dec_seqs[dec_seqs.size()-1] != 206) begin
      $display("FAIL diverted packet: E %0d, last hold lane sequence %0d, expected 209 and 206",
               expect_seq[0], dec_seqs[dec_seqs.size()-1]);
      errors++;
    end

    // A shadow whose check passes while its winner is pending is kept, and promoted when
    // the winner fails.
    fork
      packet(0, 300, 2, 1'b1, 60, 1'b1);
      begin
        repeat (12) @(posedge clk);
        packet(1, 300, 2, 1'b0, 0, 1'b0, -1, 1'b1, last_handle[0]);
      end
    join
    repeat (100) @(posedge clk);
    if (expect_seq[0] != 302 || dec_seqs[dec_seqs.size()-1] != 300) begin
      $display("FAIL promoted shadow: E %0d, last hold lane sequence %0d, expected 302 and 300",
               expect_seq[0], dec_seqs[dec_seqs.size()-1]);
      errors++;
    end

    // A held heartbeat beyond E bounds a range; after its release it is offered and
    // discarded, and nothing goes to the hold lane.
    begin
      int decisions_before;
      decisions_before = dec_seqs.size();
      expect_seq[0] = 398;
      packet(2, 400, 0, 1'b0);
      repeat (150) @(posedge clk);
      if (expect_seq[0] != 400 || dec_seqs.size() != decisions_before) begin
        $display("FAIL held heartbeat: E %0d, %0d hold lane decisions, expected 400 and none",
                 expect_seq[0], dec_seqs.size() - decisions_before);
        errors++;
      end
    end

    // A packet that spans a whole segment and reaches the next merges the three.
    gap_enable = 1'b0;
    expect_seq[0] = 500;
    packet(0, 502, 1, 1'b0);
    packet(1, 504, 1, 1'b0);
    packet(0, 501, 4, 1'b0);
    repeat (20) @(posedge clk);
    manual_req = manual_req + 1;
    repeat (200) @(posedge clk);
    if (expect_seq[0] != 505 || dec_seqs[dec_seqs.size()-1] != 501) begin
      $display("FAIL spanning packet: E %0d, last hold lane sequence %0d, expected 505 and 501",
               expect_seq[0], dec_seqs[dec_seqs.size()-1]);
      errors++;
    end
    gap_enable = 1'b1;

    // A head answered SHADOW stays at the head and is released after the next wake-up.
    model_shadow = 1'b1;
    expect_seq[0] = 600;
    packet(1, 600, 2, 1'b0);
    repeat (40) @(posedge clk);
    model_shadow = 1'b0;
    task_wake <= 1'b1;
    @(posedge clk);
    task_wake <= 1'b0;
    repeat (100) @(posedge clk);
    if (expect_seq[0] != 602 || dec_seqs[dec_seqs.size()-1] != 600) begin
      $display("FAIL head kept as a shadow: E %0d, last hold lane sequence %0d, expected 602 and 600",
               expect_seq[0], dec_seqs[dec_seqs.size()-1]);
      errors++;
    end

    // Four good shadows fill the shadow table, a fifth is placed as a held packet and
    // answered SHADOW, and the winner's good check frees all five.
    begin
      int decisions_before;
      decisions_before = dec_seqs.size();
      expect_seq[0] = 704;
      model_shadow = 1'b1;
      for (int k = 0; k < 5; k++) begin
        packet(k % 4, 700, 4, 1'b0, 0, 1'b0, -1, 1'b1, 10'h3ff);
      end
      repeat (40) @(posedge clk);
      @(posedge clk);
      arb_res_valid[3] <= 1'b1;
      arb_res_bad[3] <= 1'b0;
      arb_res_handle[3*H_W+:H_W] <= 10'h3ff;
      @(posedge clk);
      arb_res_valid[3] <= 1'b0;
      model_shadow = 1'b0;
      task_wake <= 1'b1;
      @(posedge clk);
      task_wake <= 1'b0;
      repeat (100) @(posedge clk);
      if (dec_seqs.size() != decisions_before || expect_seq[0] != 704) begin
        $display("FAIL shadows with a good winner: E %0d, %0d hold lane decisions, expected 704 and none",
                 expect_seq[0], dec_seqs.size() - decisions_before);
        errors++;
      end
    end

    // A session switch: the old session's range is released and its held packet delivered,
    // then the lowest new-session packet starts the new session and the next follows.
    gap_enable = 1'b0;
    expect_seq[0] = 800;
    packet(0, 802, 1, 1'b0);
    fork
      packet(1, 7, 1, 1'b0, 0, 1'b0, -1, 1'b0, '0, 1'b1);
      packet(2, 5, 2, 1'b0, 0, 1'b0, -1, 1'b0, '0, 1'b1);
    join
    repeat (200) @(posedge clk);
    gap_enable = 1'b1;
    if (expect_seq[0] != 8 || starts_seen != 1 || dec_seqs.size() < 3 ||
        dec_seqs[dec_seqs.size()-3] != 802 || dec_seqs[dec_seqs.size()-2] != 5 ||
        dec_seqs[dec_seqs.size()-1] != 7) begin
      $display("FAIL session switch: E %0d, %0d starts, hold lane decisions %p", expect_seq[0],
               starts_seen, dec_seqs);
      errors++;
    end

    repeat (100) @(posedge clk);
    if (dut.u_handles.handles_free != 1019) begin
      $display("FAIL %0d handles free at the end, expected 1019", dut.u_handles.handles_free);
      errors++;
    end
    if (lost_seen != 0) errors++;

    if (chk_seen != dec_seqs.size()) begin
      $display("FAIL %0d hold lane check results for %0d decisions", chk_seen, dec_seqs.size());
      errors++;
    end

    if (dec_seqs.size() < 3 || dec_seqs[0] != 101 || dec_seqs[1] != 102 || dec_seqs[2] != 103) begin
      $display("FAIL hold lane decisions %p, expected 101, 102, 103 first", dec_seqs);
      errors++;
    end
    $display("%s hold_smoke, free handles %0d", errors == 0 ? "PASS" : "FAIL",
             dut.u_handles.handles_free);
    $finish;
  end

endmodule
