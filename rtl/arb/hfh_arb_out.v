// Stage 2 of the arbiter: registered decisions, check results and counter events.

module hfh_arb_out (
    clk,
    rst_n,
    clear,
    h1_valid,
    h1_channel,
    h1_count,
    h1_end,
    h1_plen,
    h1_poff,
    h1_time,
    h1_top,
    h1_moff,
    h1_lenfmt,
    h1_own,
    h1_own_bad,
    h1_cand,
    h1_cand_handle,
    fc_hit,
    f1_bad,
    rec_deliver,
    rec_channel,
    rec_cancel_first,
    rec_end,
    rec_time,
    dec_direct,
    dec_held,
    dec_held_empty,
    dec_shadow,
    dec_winner,
    shadow_dup,
    dec_cand_grant,
    cand_defer,
    h1_epoch,
    dec_out_seq,
    dec_out_skip,
    dec_out_flags,
    dec_cancel_first,
    dec_duplicate,
    dec_old_session,
    dec_switched,
    dec_hold_drop,
    dec_heartbeat,
    dec_eos,
    dec_reset_drop,
    dec_unmatched,
    arb_dec_valid,
    arb_dec_action,
    arb_dec_channel,
    arb_dec_seq,
    arb_dec_skip,
    arb_dec_count,
    arb_dec_plen,
    arb_dec_poff,
    arb_dec_moff,
    arb_dec_lenfmt,
    arb_dec_seqw,
    arb_dec_time,
    arb_dec_flags,
    arb_dec_epoch,
    arb_chk_valid,
    arb_chk_bad,
    arb_chk_channel,
    arb_chk_first,
    arb_chk_end,
    arb_chk_time,
    arb_grant_valid,
    arb_grant_action,
    arb_grant_handle,
    arb_grant_seq,
    arb_grant_skip,
    arb_grant_flags,
    arb_grant_winner,
    arb_dec_winner,
    arb_event,
    arb_fx_event,
    h1_fix,
    fix_dec_valid,
    fix_dec_action,
    fix_dec_channel,
    fix_dec_seq,
    fix_dec_skip,
    fix_dec_count,
    fix_dec_plen,
    fix_dec_poff,
    fix_dec_moff,
    fix_dec_lenfmt,
    fix_dec_seqw,
    fix_dec_time,
    fix_dec_flags,
    fix_dec_winner,
    fix_chk_valid,
    fix_chk_bad,
    fix_chk_channel,
    fix_chk_first,
    fix_chk_end,
    fix_chk_time
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hfh_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam L = HFH_LINES;

  input wire clk;
  input wire rst_n;
  input wire clear;

  // STAGE 1 HEADERS AND CHECKS
  input wire [L-1:0] h1_valid;
  input wire [L*HFH_CH_W-1:0] h1_channel;
  input wire [L*HFH_CNT_W-1:0] h1_count;
  input wire [L*HFH_SEQ_W-1:0] h1_end;
  input wire [L*HFH_PLEN_W-1:0] h1_plen;
  input wire [L*HFH_POFF_W-1:0] h1_poff;
  input wire [L*HFH_TS_W-1:0] h1_time;
  input wire [L*3-1:0] h1_top;
  input wire [L*HFH_MOFF_W-1:0] h1_moff;
  input wire [L*4-1:0] h1_lenfmt;
  input wire [L-1:0] h1_own;
  input wire [L-1:0] h1_own_bad;
  input wire h1_cand;  // slot 0 holds a hold candidate
  input wire [HFH_HANDLE_W-1:0] h1_cand_handle;

  // STAGE 1 DECISIONS
  input wire [L-1:0] fc_hit;
  input wire [L-1:0] f1_bad;
  input wire [L-1:0] rec_deliver;
  input wire [L*HFH_CH_W-1:0] rec_channel;
  input wire [L*HFH_SEQ_W-1:0] rec_cancel_first;
  input wire [L*HFH_SEQ_W-1:0] rec_end;
  input wire [L*HFH_TS_W-1:0] rec_time;
  input wire [L-1:0] dec_direct;
  input wire [L-1:0] dec_held;
  input wire [L-1:0] dec_held_empty;  // held heartbeat or end of session, sent with count 0
  input wire [L-1:0] dec_shadow;
  input wire [L*HFH_HANDLE_W-1:0] dec_winner;
  input wire [HFH_EV_CNT_W-1:0] shadow_dup;
  input wire dec_cand_grant;  // the candidate is granted direct
  input wire cand_defer;  // an offer whose check is neither known good nor open
  input wire [L-1:0] h1_epoch;
  input wire [L*HFH_SEQ_W-1:0] dec_out_seq;
  input wire [L*HFH_SKIP_W-1:0] dec_out_skip;
  input wire [L*3-1:0] dec_out_flags;
  input wire [L*HFH_SEQ_W-1:0] dec_cancel_first;
  input wire [L-1:0] dec_duplicate;
  input wire [L-1:0] dec_old_session;
  input wire [L-1:0] dec_switched;  // a new session is held, counted as a switch
  input wire [L-1:0] dec_hold_drop;
  input wire [L-1:0] dec_heartbeat;
  input wire [L-1:0] dec_eos;
  input wire [L-1:0] dec_reset_drop;
  input wire [L-1:0] dec_unmatched;

  // DECISIONS, CHECK RESULTS, COUNTERS
  output reg [L-1:0] arb_dec_valid;
  output reg [L*HFH_ACT_W-1:0] arb_dec_action;
  output reg [L*HFH_CH_W-1:0] arb_dec_channel;
  output reg [L*HFH_SEQ_W-1:0] arb_dec_seq;
  output reg [L*HFH_SKIP_W-1:0] arb_dec_skip;
  output reg [L*HFH_CNT_W-1:0] arb_dec_count;
  output reg [L*HFH_PLEN_W-1:0] arb_dec_plen;
  output reg [L*HFH_POFF_W-1:0] arb_dec_poff;
  output reg [L*HFH_MOFF_W-1:0] arb_dec_moff;
  output reg [L*4-1:0] arb_dec_lenfmt;
  output reg [L*4-1:0] arb_dec_seqw;
  output reg [L*HFH_TS_W-1:0] arb_dec_time;
  output reg [L*3-1:0] arb_dec_flags;
  output reg [L-1:0] arb_dec_epoch;
  output reg [L-1:0] arb_chk_valid;
  output reg [L-1:0] arb_chk_bad;
  output reg [L*HFH_CH_W-1:0] arb_chk_channel;
  output reg [L*HFH_SEQ_W-1:0] arb_chk_first;
  output reg [L*HFH_SEQ_W-1:0] arb_chk_end;
  output reg [L*HFH_TS_W-1:0] arb_chk_time;
  output reg arb_grant_valid;
  output reg [HFH_ACT_W-1:0] arb_grant_action;
  output reg [HFH_HANDLE_W-1:0] arb_grant_handle;
  output reg [HFH_SEQ_W-1:0] arb_grant_seq;
  output reg [HFH_SKIP_W-1:0] arb_grant_skip;
  output reg [2:0] arb_grant_flags;
  output reg [HFH_HANDLE_W-1:0] arb_grant_winner;
  output reg [L*HFH_HANDLE_W-1:0] arb_dec_winner;
  output reg [HFH_AM_EV_N*HFH_EV_CNT_W-1:0] arb_event;
  output reg [HFH_FX_EV_N*HFH_EV_CNT_W-1:0] arb_fx_event;

  // REBUILT PACKETS
  input wire h1_fix;  // slot 0 holds a rebuilt packet
  output wire fix_dec_valid;
  output wire [HFH_ACT_W-1:0] fix_dec_action;
  output wire [HFH_CH_W-1:0] fix_dec_channel;
  output wire [HFH_SEQ_W-1:0] fix_dec_seq;
  output wire [HFH_SKIP_W-1:0] fix_dec_skip;
  output wire [HFH_CNT_W-1:0] fix_dec_count;
  output wire [HFH_PLEN_W-1:0] fix_dec_plen;
  output wire [HFH_POFF_W-1:0] fix_dec_poff;
  output wire [HFH_MOFF_W-1:0] fix_dec_moff;
  output wire [3:0] fix_dec_lenfmt;
  output wire [3:0] fix_dec_seqw;
  output wire [HFH_TS_W-1:0] fix_dec_time;
  output wire [2:0] fix_dec_flags;
  output wire [HFH_HANDLE_W-1:0] fix_dec_winner;
  output reg fix_chk_valid;
  output wire fix_chk_bad;
  output reg [HFH_CH_W-1:0] fix_chk_channel;
  output reg [HFH_SEQ_W-1:0] fix_chk_first;
  output reg [HFH_SEQ_W-1:0] fix_chk_end;
  output reg [HFH_TS_W-1:0] fix_chk_time;

  // STAGE 2: DECISIONS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_dec_valid <= {L{1'b0}};
    end else if (clear) begin
      arb_dec_valid <= {L{1'b0}};
    end else begin
      arb_dec_valid <= h1_valid;
    end
  end

  reg [L*HFH_ACT_W-1:0] dec_action;
  reg [L*4-1:0] dec_seqw;
  reg [L*HFH_CNT_W-1:0] dec_count;
  reg [L-1:0] granted;  // direct decision or range release
  reg [L-1:0] deferred;

  // An offered shadow whose check result is unknown here is answered HOLD, so hold offers
  // it again once the check is in and the duplicate count stays exact.
  always @* begin : b_dec_fields
    integer i;

    granted  = dec_direct | {{(L - 1) {1'b0}}, dec_cand_grant};
    deferred = dec_shadow & {{(L - 1) {1'b0}}, h1_cand && cand_defer};
    for (i = 0; i < L; i = i + 1) begin
      if (granted[i]) begin
        dec_action[i*HFH_ACT_W+:HFH_ACT_W] = HFH_ACT_DIRECT;
      end else if (dec_held[i] || deferred[i]) begin
        dec_action[i*HFH_ACT_W+:HFH_ACT_W] = HFH_ACT_HOLD;
      end else if (dec_shadow[i]) begin
        dec_action[i*HFH_ACT_W+:HFH_ACT_W] = HFH_ACT_SHADOW;
      end else begin
        dec_action[i*HFH_ACT_W+:HFH_ACT_W] = HFH_ACT_DISCARD;
      end
      dec_seqw[i*4+:4] = {1'b0, h1_top[i*3+:3]} + 4'd1;
      // The count field of an end of session carries its marker value, not a count.
      dec_count[i*HFH_CNT_W+:HFH_CNT_W] = dec_held_empty[i] ? {HFH_CNT_W{1'b0}} :
          h1_count[i*HFH_CNT_W+:HFH_CNT_W];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_dec_action <= {(L * HFH_ACT_W) {1'b0}};
      arb_dec_channel <= {(L * HFH_CH_W) {1'b0}};
      arb_dec_seq <= {(L * HFH_SEQ_W) {1'b0}};
      arb_dec_skip <= {(L * HFH_SKIP_W) {1'b0}};
      arb_dec_count <= {(L * HFH_CNT_W) {1'b0}};
      arb_dec_plen <= {(L * HFH_PLEN_W) {1'b0}};
      arb_dec_poff <= {(L * HFH_POFF_W) {1'b0}};
      arb_dec_moff <= {(L * HFH_MOFF_W) {1'b0}};
      arb_dec_lenfmt <= {(L * 4) {1'b0}};
      arb_dec_seqw <= {(L * 4) {1'b0}};
      arb_dec_time <= {(L * HFH_TS_W) {1'b0}};
      arb_dec_flags <= {(L * 3) {1'b0}};
      arb_dec_epoch <= {L{1'b0}};
      arb_dec_winner <= {(L * HFH_HANDLE_W) {1'b0}};
    end else begin
      arb_dec_winner <= dec_winner;
      arb_dec_action <= dec_action;
      arb_dec_channel <= h1_channel;
      arb_dec_seq <= dec_out_seq;
      arb_dec_skip <= dec_out_skip;
      arb_dec_count <= dec_count;
      arb_dec_plen <= h1_plen;
      arb_dec_poff <= h1_poff;
      arb_dec_moff <= h1_moff;
      arb_dec_lenfmt <= h1_lenfmt;
      arb_dec_seqw <= dec_seqw;
      arb_dec_time <= h1_time;
      arb_dec_flags <= dec_out_flags;
      arb_dec_epoch <= h1_epoch;
    end
  end

  // STAGE 2: GRANTS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_grant_valid <= 1'b0;
    end else if (clear) begin
      arb_grant_valid <= 1'b0;
    end else begin
      arb_grant_valid <= h1_cand;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_grant_action <= {HFH_ACT_W{1'b0}};
      arb_grant_handle <= {HFH_HANDLE_W{1'b0}};
      arb_grant_seq <= {HFH_SEQ_W{1'b0}};
      arb_grant_skip <= {HFH_SKIP_W{1'b0}};
      arb_grant_flags <= 3'd0;
      arb_grant_winner <= {HFH_HANDLE_W{1'b0}};
    end else begin
      arb_grant_winner <= dec_winner[HFH_HANDLE_W-1:0];
      arb_grant_action <= dec_action[HFH_ACT_W-1:0];
      arb_grant_handle <= h1_cand_handle;
      arb_grant_seq <= dec_out_seq[HFH_SEQ_W-1:0];
      arb_grant_skip <= dec_out_skip[HFH_SKIP_W-1:0];
      arb_grant_flags <= dec_out_flags[2:0];
    end
  end

  // STAGE 2: CHECK RESULTS
  // A check that arrives with its own header is sent one cycle after the decision, so the
  // lane always has the decision first.
  reg [L-1:0] own_valid_q;
  reg [L-1:0] own_bad_q;
  reg [L*HFH_CH_W-1:0] own_channel_q;
  reg [L*HFH_SEQ_W-1:0] own_first_q;
  reg [L*HFH_SEQ_W-1:0] own_end_q;
  reg [L*HFH_TS_W-1:0] own_time_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_valid_q   <= {L{1'b0}};
      arb_chk_valid <= {L{1'b0}};
    end else if (clear) begin
      own_valid_q   <= {L{1'b0}};
      arb_chk_valid <= {L{1'b0}};
    end else begin
      own_valid_q   <= dec_direct & h1_own;
      arb_chk_valid <= (fc_hit & rec_deliver) | own_valid_q;
    end
  end

  reg [L-1:0] chk_bad;
  reg [L*HFH_CH_W-1:0] chk_channel;
  reg [L*HFH_SEQ_W-1:0] chk_first;
  reg [L*HFH_SEQ_W-1:0] chk_end;
  reg [L*HFH_TS_W-1:0] chk_time;

  always @* begin : b_chk_fields
    integer l;

    for (l = 0; l < L; l = l + 1) begin
      if (fc_hit[l]) begin
        chk_bad[l] = f1_bad[l];
        chk_channel[l*HFH_CH_W+:HFH_CH_W] = rec_channel[l*HFH_CH_W+:HFH_CH_W];
        chk_first[l*HFH_SEQ_W+:HFH_SEQ_W] = rec_cancel_first[l*HFH_SEQ_W+:HFH_SEQ_W];
        chk_end[l*HFH_SEQ_W+:HFH_SEQ_W] = rec_end[l*HFH_SEQ_W+:HFH_SEQ_W];
        chk_time[l*HFH_TS_W+:HFH_TS_W] = rec_time[l*HFH_TS_W+:HFH_TS_W];
      end else begin
        chk_bad[l] = own_bad_q[l];
        chk_channel[l*HFH_CH_W+:HFH_CH_W] = own_channel_q[l*HFH_CH_W+:HFH_CH_W];
        chk_first[l*HFH_SEQ_W+:HFH_SEQ_W] = own_first_q[l*HFH_SEQ_W+:HFH_SEQ_W];
        chk_end[l*HFH_SEQ_W+:HFH_SEQ_W] = own_end_q[l*HFH_SEQ_W+:HFH_SEQ_W];
        chk_time[l*HFH_TS_W+:HFH_TS_W] = own_time_q[l*HFH_TS_W+:HFH_TS_W];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_bad_q <= {L{1'b0}};
      own_channel_q <= {(L * HFH_CH_W) {1'b0}};
      own_first_q <= {(L * HFH_SEQ_W) {1'b0}};
      own_end_q <= {(L * HFH_SEQ_W) {1'b0}};
      own_time_q <= {(L * HFH_TS_W) {1'b0}};
      arb_chk_bad <= {L{1'b0}};
      arb_chk_channel <= {(L * HFH_CH_W) {1'b0}};
      arb_chk_first <= {(L * HFH_SEQ_W) {1'b0}};
      arb_chk_end <= {(L * HFH_SEQ_W) {1'b0}};
      arb_chk_time <= {(L * HFH_TS_W) {1'b0}};
    end else begin
      own_bad_q <= h1_own_bad;
      own_channel_q <= h1_channel;
      own_first_q <= dec_cancel_first;
      own_end_q <= h1_end;
      own_time_q <= h1_time;
      arb_chk_bad <= chk_bad;
      arb_chk_channel <= chk_channel;
      arb_chk_first <= chk_first;
      arb_chk_end <= chk_end;
      arb_chk_time <= chk_time;
    end
  end

  // STAGE 2: COUNTER EVENTS
  reg [HFH_AM_EV_N*HFH_EV_CNT_W-1:0] event_d;
  reg [HFH_FX_EV_N*HFH_EV_CNT_W-1:0] fx_event_d;
  reg [HFH_EV_CNT_W:0] dup_sum;

  function [HFH_EV_CNT_W-1:0] ones;
    input [L-1:0] bits;
    integer b;
    begin
      ones = {HFH_EV_CNT_W{1'b0}};
      for (b = 0; b < L; b = b + 1) begin
        ones = ones + {{(HFH_EV_CNT_W - 1) {1'b0}}, bits[b]};
      end
    end
  endfunction

  always @* begin
    event_d = {(HFH_AM_EV_N * HFH_EV_CNT_W) {1'b0}};
    event_d[HFH_AM_EV_DIRECT*HFH_EV_CNT_W+:HFH_EV_CNT_W] =
        ones(dec_direct & ~{{(L - 1) {1'b0}}, h1_cand});
    dup_sum = {1'b0, ones(dec_duplicate)} + {1'b0, shadow_dup};
    event_d[HFH_AM_EV_DUPLICATE*HFH_EV_CNT_W+:HFH_EV_CNT_W] =
        dup_sum[HFH_EV_CNT_W] ? {HFH_EV_CNT_W{1'b1}} : dup_sum[HFH_EV_CNT_W-1:0];
    event_d[HFH_AM_EV_OLD_SESSION*HFH_EV_CNT_W+:HFH_EV_CNT_W] = ones(dec_old_session);
    event_d[HFH_AM_EV_SESSION*HFH_EV_CNT_W+:HFH_EV_CNT_W] = ones(dec_switched);
    event_d[HFH_AM_EV_HOLD_DROP*HFH_EV_CNT_W+:HFH_EV_CNT_W] = ones(dec_hold_drop);
    event_d[HFH_AM_EV_HEARTBEAT*HFH_EV_CNT_W+:HFH_EV_CNT_W] = ones(dec_heartbeat);
    event_d[HFH_AM_EV_EOS*HFH_EV_CNT_W+:HFH_EV_CNT_W] = ones(dec_eos);
    event_d[HFH_AM_EV_CHAN_RESET_DROP*HFH_EV_CNT_W+:HFH_EV_CNT_W] = ones(dec_reset_drop);
    fx_event_d = {(HFH_FX_EV_N * HFH_EV_CNT_W) {1'b0}};
    fx_event_d[HFH_FX_EV_REPLIES_UNMATCHED*HFH_EV_CNT_W+:HFH_EV_CNT_W] = ones(dec_unmatched);
  end


  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_event <= {(HFH_AM_EV_N * HFH_EV_CNT_W) {1'b0}};
      arb_fx_event <= {(HFH_FX_EV_N * HFH_EV_CNT_W) {1'b0}};
    end else if (clear) begin
      arb_event <= {(HFH_AM_EV_N * HFH_EV_CNT_W) {1'b0}};
      arb_fx_event <= {(HFH_FX_EV_N * HFH_EV_CNT_W) {1'b0}};
    end else begin
      arb_event <= event_d;
      arb_fx_event <= fx_event_d;
    end
  end

  // STAGE 2: REBUILT PACKETS
  // The fix lane's decision is slot 0's registered decision, and its check result, good
  // because the packet passed its CRC, follows one cycle later.
  reg fix_dec_valid_q;
  reg [HFH_SEQ_W-1:0] fix_end_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fix_dec_valid_q <= 1'b0;
      fix_chk_valid   <= 1'b0;
    end else if (clear) begin
      fix_dec_valid_q <= 1'b0;
      fix_chk_valid   <= 1'b0;
    end else begin
      fix_dec_valid_q <= h1_fix;
      fix_chk_valid   <= fix_dec_valid_q && fix_dec_action == HFH_ACT_DIRECT;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fix_end_q <= {HFH_SEQ_W{1'b0}};
      fix_chk_channel <= {HFH_CH_W{1'b0}};
      fix_chk_first <= {HFH_SEQ_W{1'b0}};
      fix_chk_end <= {HFH_SEQ_W{1'b0}};
      fix_chk_time <= {HFH_TS_W{1'b0}};
    end else begin
      fix_end_q <= h1_end[HFH_SEQ_W-1:0];
      fix_chk_channel <= fix_dec_channel;
      fix_chk_first <= fix_dec_seq;
      fix_chk_end <= fix_end_q;
      fix_chk_time <= fix_dec_time;
    end
  end

  assign fix_dec_valid = fix_dec_valid_q;
  assign fix_dec_action = arb_dec_action[HFH_ACT_W-1:0];
  assign fix_dec_channel = arb_dec_channel[HFH_CH_W-1:0];
  assign fix_dec_seq = arb_dec_seq[HFH_SEQ_W-1:0];
  assign fix_dec_skip = arb_dec_skip[HFH_SKIP_W-1:0];
  assign fix_dec_count = arb_dec_count[HFH_CNT_W-1:0];
  assign fix_dec_plen = arb_dec_plen[HFH_PLEN_W-1:0];
  assign fix_dec_poff = arb_dec_poff[HFH_POFF_W-1:0];
  assign fix_dec_moff = arb_dec_moff[HFH_MOFF_W-1:0];
  assign fix_dec_lenfmt = arb_dec_lenfmt[3:0];
  assign fix_dec_seqw = arb_dec_seqw[3:0];
  assign fix_dec_time = arb_dec_time[HFH_TS_W-1:0];
  assign fix_dec_flags = arb_dec_flags[2:0];
  assign fix_chk_bad = 1'b0;
  assign fix_dec_winner = arb_dec_winner[HFH_HANDLE_W-1:0];

endmodule
