// Store handles on the decisions and the frame checks of kept packets for the hold unit.

module hfh_arb_res (
    clk,
    rst_n,
    clear,
    hold_hdl_valid,
    hold_hdl_handle,
    arb_dec_valid,
    arb_dec_action,
    fix_dec_valid,
    fix_dec_action,
    h1_valid,
    h1_fix,
    h1_own,
    h1_own_bad,
    h1_tag,
    h1_channel,
    h1_cand_handle,
    h1_cand,
    h1_cand_good,
    f1_valid,
    f1_bad,
    f1_tag,
    rec_valid,
    rec_handle,
    rec_channel,
    rec_set,
    rec_first,
    fc_hit,
    dec_keep,
    dec_new,
    dec_first_held,
    dec_shadow,
    dec_winner,
    dec_winner_line,
    keep_ok,
    cand_open,
    cand_line,
    cand_tag,
    cand_defer,
    new_commit,
    new_drop,
    new_open,
    kept_channel,
    kept_open,
    shadow_dup,
    rec_shadowed,
    promote_open,
    promote_drop,
    promote_fail,
    hold_cand_valid,
    hold_cand_ready,
    hold_cand_channel,
    cand_stale,
    hold_shadow_lost_valid,
    hold_shadow_lost_handle,
    hold_shadow_lost_channel,
    chan_promote,
    lost_promote,
    lost_drop,
    lost_drop_channel,
    lost_end,
    lost_wake,
    lost_wake_channel,
    arb_dec_handle,
    arb_dec_first,
    fix_dec_handle,
    arb_res_valid,
    arb_res_bad,
    arb_res_handle
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hfh_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam L = HFH_LINES;
  localparam S = HFH_SOURCES;
  localparam H_W = HFH_HANDLE_W;

  input wire clk;
  input wire rst_n;
  input wire clear;

  // READY HANDLES AND DECISIONS LEAVING STAGE 2
  input wire [S-1:0] hold_hdl_valid;
  input wire [S*H_W-1:0] hold_hdl_handle;
  input wire [L-1:0] arb_dec_valid;
  input wire [L*HFH_ACT_W-1:0] arb_dec_action;
  input wire fix_dec_valid;
  input wire [HFH_ACT_W-1:0] fix_dec_action;

  // STAGE 1
  input wire [L-1:0] h1_valid;  // line headers
  input wire h1_fix;
  input wire [L-1:0] h1_own;
  input wire [L-1:0] h1_own_bad;
  input wire [L*HFH_TAG_W-1:0] h1_tag;
  input wire [L*HFH_CH_W-1:0] h1_channel;
  input wire [H_W-1:0] h1_cand_handle;
  input wire h1_cand;  // slot 0 holds a hold candidate
  input wire h1_cand_good;
  input wire [L-1:0] f1_valid;
  input wire [L-1:0] f1_bad;
  input wire [L*HFH_TAG_W-1:0] f1_tag;
  input wire [L-1:0] rec_valid;
  input wire [L*H_W-1:0] rec_handle;
  input wire [L*HFH_CH_W-1:0] rec_channel;
  input wire [L-1:0] rec_set;  // a new pending winner takes the record of line l
  input wire [L-1:0] rec_first;  // the record of line l is a first packet after a reset
  input wire [L-1:0] fc_hit;  // the check of line l resolves its record
  input wire [L-1:0] dec_keep;  // decision of slot i is not a discard
  input wire [L-1:0] dec_new;  // held packet of a new session
  input wire [L-1:0] dec_first_held;  // held first packet of a channel without state
  input wire [L-1:0] dec_shadow;
  input wire [L*H_W-1:0] dec_winner;
  input wire [L*HFH_LINE_W-1:0] dec_winner_line;
  output reg [L-1:0] keep_ok;  // slot i has a ready handle and a free source register
  output reg cand_open;
  output reg [HFH_LINE_W-1:0] cand_line;
  output reg [HFH_TAG_W-1:0] cand_tag;
  output wire cand_defer;  // the candidate's check is neither known good nor open

  // NEW-SESSION PACKETS AND SHADOWS
  output reg [L-1:0] new_commit;  // good check of line l's new-session packet
  output reg [L-1:0] new_drop;  // the last open new-session packet of its channel failed
  output reg [L-1:0] new_open;  // open new-session packet left after this cycle
  output wire [L*HFH_CH_W-1:0] kept_channel;
  output wire [L-1:0] kept_open;  // line l keeps a packet whose check is open
  output reg [HFH_EV_CNT_W-1:0] shadow_dup;  // shadows freed by their winner's good check

  // PROMOTIONS
  output reg [L-1:0] rec_shadowed;  // the winner in record l keeps a shadow past this cycle
  output reg [L-1:0] promote_open;  // line l keeps a promoted shadow whose check is open or passes now
  output reg [L-1:0] promote_drop;  // the last tentative shadow of the channel failed
  output reg [L-1:0] promote_fail;  // a promoted shadow of line l failed
  input wire hold_cand_valid;  // candidate port, stage 0
  input wire hold_cand_ready;
  input wire [HFH_CH_W-1:0] hold_cand_channel;
  output wire cand_stale;  // the stage 1 candidate was offered before hold saw a promotion event

  // LOST SHADOWS
  input wire hold_shadow_lost_valid;
  input wire [H_W-1:0] hold_shadow_lost_handle;
  input wire [HFH_CH_W-1:0] hold_shadow_lost_channel;
  input wire [HFH_CHANNELS-1:0] chan_promote;  // phase promotion with the header writes applied
  input wire lost_promote;  // chan_promote of the registered report's channel, read early
  output reg lost_drop;  // a lost promoted shadow was the last tentative one of its channel
  output reg [HFH_CH_W-1:0] lost_drop_channel;
  output reg [L-1:0] lost_end;  // lost_drop of the channel of stage 1 header i
  output reg lost_wake;  // a promoted shadow was reported lost
  output reg [HFH_CH_W-1:0] lost_wake_channel;

  // TO THE HOLD UNIT
  output reg [L*H_W-1:0] arb_dec_handle;
  output reg [L-1:0] arb_dec_first;  // held as the first packet of a promotion
  output reg [H_W-1:0] fix_dec_handle;
  output reg [S-1:0] arb_res_valid;
  output reg [S-1:0] arb_res_bad;
  output reg [S*H_W-1:0] arb_res_handle;

  // KEPT PACKETS WITH AN OPEN CHECK
  // A line has at most one kept packet whose frame check is open, because the receiver
  // sends a packet's check no later than the line's next header.
  reg [L-1:0] open_q;
  reg [L*HFH_TAG_W-1:0] tag_q;
  reg [L*H_W-1:0] handle_q;
  reg [L-1:0] own_q;  // kept with its own check in the same cycle, result one cycle later
  reg [L-1:0] own_bad_q;
  reg fix_q;
  reg [L-1:0] new_q;
  reg [L*HFH_CH_W-1:0] channel_q;
  reg [L-1:0] shadow_q;
  reg [L*HFH_LINE_W-1:0] winner_line_q;
  reg [L*H_W-1:0] winner_q;
  reg [L*3-1:0] shadows_q;  // shadows of the winner in record l with a good check, saturating
  reg [L*3-1:0] lshadows_q;  // those of them counted once per packet
  reg [L-1:0] freed_q;  // the kept packet is a shadow whose winner passed
  reg [L-1:0] promoted_q;  // a shadow of a first packet that failed
  reg [L-1:0] tentative_q;  // promoted while no shadow of that winner had passed
  reg [L-1:0] former_q;  // promoted from a shadow, not a held first packet

  // HANDLES
  // Hold takes a handle in the cycle it sees the decision, and clears its valid bit one
  // cycle later, so a handle on a decision leaving stage 2 now is not offered again.
  reg [S-1:0] taken;
  reg [S-1:0] handle_ok;
  reg [L-1:0] hit;
  reg [L-1:0] line_keep;
  reg fix_keep;

  always @* begin : b_handles
    integer l;

    for (l = 0; l < L; l = l + 1) begin
      taken[l] = arb_dec_valid[l] && arb_dec_action[l*HFH_ACT_W+:HFH_ACT_W] != HFH_ACT_DISCARD;
    end
    taken[S-1] = fix_dec_valid && fix_dec_action != HFH_ACT_DISCARD;
    handle_ok  = hold_hdl_valid & ~taken;

    for (l = 0; l < L; l = l + 1) begin
      hit[l] = f1_valid[l] && open_q[l] &&
          f1_tag[l*HFH_TAG_W+:HFH_TAG_W] == tag_q[l*HFH_TAG_W+:HFH_TAG_W];
      keep_ok[l] = handle_ok[l] && (!open_q[l] || hit[l]);
      line_keep[l] = h1_valid[l] && dec_keep[l];
    end
    if (h1_fix) begin
      keep_ok[0] = handle_ok[S-1];
    end
    fix_keep = h1_fix && dec_keep[0];
  end

  // OFFERED PACKET WITH ITS CHECK OPEN
  always @* begin : b_cand
    integer l;

    cand_open = 1'b0;
    cand_line = {HFH_LINE_W{1'b0}};
    cand_tag  = {HFH_TAG_W{1'b0}};
    for (l = 0; l < L; l = l + 1) begin
      if (open_q[l] && !hit[l] && !rec_valid[l] && handle_q[l*H_W+:H_W] == h1_cand_handle) begin
        cand_open = 1'b1;
        cand_line = l[HFH_LINE_W-1:0];
        cand_tag  = tag_q[l*HFH_TAG_W+:HFH_TAG_W];
      end
    end
  end

  // NEW-SESSION CHECKS
  always @* begin : b_new
    integer l;
    integer m;
    reg others;

    for (l = 0; l < L; l = l + 1) begin
      new_commit[l] = hit[l] && !f1_bad[l] && new_q[l];
      new_open[l]   = open_q[l] && new_q[l] && !hit[l];
    end
    for (l = 0; l < L; l = l + 1) begin
      others = 1'b0;
      for (m = 0; m < L; m = m + 1) begin
        if (m != l && new_open[m] &&
            channel_q[m*HFH_CH_W+:HFH_CH_W] == channel_q[l*HFH_CH_W+:HFH_CH_W]) begin
          others = 1'b1;
        end
      end
      new_drop[l] = hit[l] && f1_bad[l] && new_q[l] && !others;
    end
  end

  assign kept_channel = channel_q;
  assign kept_open = open_q;
  assign cand_defer = h1_cand && !h1_cand_good && !cand_open;

  // LOST REPORTS
  // The report is registered on entry and applied before the frame checks of its cycle.
  // A line's kept shadow with its check open is found by its record, and a shadow whose
  // check passed by its source's entry.
  localparam G = L + 1;  // good-shadow entries: lines 0 to 3, then slot 0

  reg lost_valid_q;
  reg [HFH_CH_W-1:0] lost_channel_q;
  reg [L-1:0] lost_line_match_q;  // handle of line l's kept packet is the reported one
  reg [G-1:0] lost_ent_match_q;  // handle of entry s is the reported one
  reg [G-1:0] ent_valid_q;
  reg [G*H_W-1:0] ent_handle_q;
  reg [G*HFH_LINE_W-1:0] ent_line_q;  // winner's record while it is pending
  reg [G-1:0] ent_promoted_q;
  reg [G*HFH_CH_W-1:0] ent_channel_q;  // channel of a promoted entry
  reg [G-1:0] ent_counted_q;  // its shadow is in its record's lshadows_q
  reg [HFH_CHANNELS*3-1:0] promo_count_q;  // good shadows of a promotion that no entry holds
  reg [HFH_HANDLES-1:0] marked_q;  // the handle's packet was taken or answered as a shadow
  reg cand_marked;

  reg [L-1:0] lost_open;  // the report names line l's open shadow
  reg [G-1:0] lost_ent;
  reg [L*3-1:0] shadows_base;  // good shadows of record r after the report
  reg [L*3-1:0] tracked;  // good shadows of record r held in entries after the report
  reg [L*3-1:0] lshadows_base;  // line and rebuilt good shadows of record r after the report
  reg lost_none;  // the report matches no kept shadow and no entry
  reg lost_pending;  // and its channel has a pending winner

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lost_valid_q <= 1'b0;
    end else if (clear) begin
      lost_valid_q <= 1'b0;
    end else begin
      lost_valid_q <= hold_shadow_lost_valid;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lost_channel_q <= {HFH_CH_W{1'b0}};
    end else begin
      lost_channel_q <= hold_shadow_lost_channel;
    end
  end

  always @* begin : b_lost
    integer l;
    integer r;
    integer s;
    reg [2:0] kept;
    reg [2:0] gone;
    reg [2:0] line_kept;
    reg [2:0] line_gone;

    for (l = 0; l < L; l = l + 1) begin
      lost_open[l] = lost_valid_q && open_q[l] && (shadow_q[l] || promoted_q[l]) &&
          lost_line_match_q[l];
    end
    for (s = 0; s < G; s = s + 1) begin
      lost_ent[s] = lost_valid_q && ent_valid_q[s] && lost_ent_match_q[s];
    end
    lost_none = lost_valid_q && lost_open == {L{1'b0}} && lost_ent == {G{1'b0}};
    lost_pending = 1'b0;
    for (r = 0; r < L; r = r + 1) begin
      gone = 3'd0;
      kept = 3'd0;
      line_gone = 3'd0;
      line_kept = 3'd0;
      for (s = 0; s < G; s = s + 1) begin
        if (ent_valid_q[s] && !ent_promoted_q[s] &&
            ent_line_q[s*HFH_LINE_W+:HFH_LINE_W] == r[HFH_LINE_W-1:0]) begin
          if (lost_ent[s]) begin
            gone = gone + 3'd1;
            line_gone = line_gone + {2'b00, ent_counted_q[s]};
          end else begin
            kept = kept + 3'd1;
            line_kept = line_kept + {2'b00, ent_counted_q[s]};
          end
        end
      end
      tracked[r*3+:3] = kept;
      if (shadows_q[r*3+:3] > gone) begin
        shadows_base[r*3+:3] = shadows_q[r*3+:3] - gone;
      end else begin
        shadows_base[r*3+:3] = 3'd0;
      end
      if (lshadows_q[r*3+:3] > line_gone) begin
        lshadows_base[r*3+:3] = lshadows_q[r*3+:3] - line_gone;
      end else begin
        lshadows_base[r*3+:3] = 3'd0;
      end

      // A shadow outside the entries is reported with its channel, and it is one of the
      // pending winner's good shadows that no entry holds.
      if (lost_none && rec_valid[r] && rec_channel[r*HFH_CH_W+:HFH_CH_W] == lost_channel_q) begin
        lost_pending = 1'b1;
        if (shadows_base[r*3+:3] > kept) begin
          shadows_base[r*3+:3] = shadows_base[r*3+:3] - 3'd1;
        end
        if (lshadows_base[r*3+:3] > line_kept) begin
          lshadows_base[r*3+:3] = lshadows_base[r*3+:3] - 3'd1;
        end
      end
    end
  end

  // SHADOW COUNTS
  // A shadow is a duplicate once both its winner's check and its own check have passed, and
  // it is counted in the cycle the later of the two is applied. A record counts the shadows
  // of its winner that passed first. A kept packet whose check is open remembers its winner,
  // and whether that winner has passed.
  reg [L*3-1:0] shadows_d;
  reg [L*3-1:0] lshadows_d;
  reg [L*3-1:0] late_count;  // shadows of record r passing with its check
  reg [HFH_EV_CNT_W+1:0] dup_sum;
  reg [L-1:0] good_now;  // slot i is decided with a check that has already passed
  reg [L-1:0] freed_set;
  reg [L-1:0] shadow_clear;
  reg cand_mark;

  // Open shadow m of the winner in record r
  reg [L*L-1:0] shadow_of;

  always @* begin : b_shadow_of
    integer r;
    integer m;

    for (r = 0; r < L; r = r + 1) begin
      for (m = 0; m < L; m = m + 1) begin
        shadow_of[r*L+m] = open_q[m] && shadow_q[m] && !freed_q[m] && !lost_open[m] && rec_valid[r] &&
            winner_line_q[m*HFH_LINE_W+:HFH_LINE_W] == r[HFH_LINE_W-1:0] &&
            winner_q[m*H_W+:H_W] == rec_handle[r*H_W+:H_W];
      end
    end
  end

  always @* begin : b_shadows
    integer r;
    integer i;
    integer m;
    reg [2:0] gain;
    reg [2:0] line_gain;
    reg [2:0] late;
    reg [3:0] sum;
    reg [3:0] line_sum;

    for (i = 0; i < L; i = i + 1) begin
      good_now[i] = h1_own[i] && !h1_own_bad[i];
    end
    if (h1_fix || h1_cand) begin
      good_now[0] = h1_fix || h1_cand_good;
    end
    cand_mark = h1_cand && dec_shadow[0] && !h1_cand_good && cand_open;

    dup_sum = {(HFH_EV_CNT_W + 2) {1'b0}};
    freed_set = {L{1'b0}};
    shadow_clear = {L{1'b0}};
    for (m = 0; m < L; m = m + 1) begin
      if (hit[m] && !f1_bad[m] && shadow_q[m] && freed_q[m] && !lost_open[m]) begin
        dup_sum = dup_sum + {{(HFH_EV_CNT_W + 1) {1'b0}}, 1'b1};
      end
    end
    for (r = 0; r < L; r = r + 1) begin
      gain = 3'd0;
      late = 3'd0;
      for (m = 0; m < L; m = m + 1) begin
        if (shadow_of[r*L+m] && hit[m] && !f1_bad[m]) begin
          if (fc_hit[r]) begin
            late = late + 3'd1;
          end else begin
            gain = gain + 3'd1;
          end
        end
        if (shadow_of[r*L+m] && !hit[m] && fc_hit[r]) begin
          freed_set[m] = !f1_bad[r];
          shadow_clear[m] = f1_bad[r];
        end
      end
      line_gain = gain;
      for (i = 0; i < L; i = i + 1) begin
        if (dec_shadow[i] && good_now[i] && !(i == 0 && h1_cand && cand_defer) &&
            dec_winner_line[i*HFH_LINE_W+:HFH_LINE_W] == r[HFH_LINE_W-1:0]) begin
          gain = gain + 3'd1;
          if (!(i == 0 && h1_cand && cand_marked)) begin
            line_gain = line_gain + 3'd1;
          end
        end
      end
      late_count[r*3+:3] = late;
      if (fc_hit[r] && !f1_bad[r]) begin
        dup_sum = dup_sum + {{(HFH_EV_CNT_W - 2) {1'b0}}, 1'b0, shadows_base[r*3+:3]} +
            {{(HFH_EV_CNT_W - 2) {1'b0}}, 1'b0, late};
      end
      if (fc_hit[r] || rec_set[r]) begin
        sum = {1'b0, gain};
        line_sum = {1'b0, line_gain};
      end else begin
        sum = {1'b0, shadows_base[r*3+:3]} + {1'b0, gain};
        line_sum = {1'b0, lshadows_base[r*3+:3]} + {1'b0, line_gain};
      end
      shadows_d[r*3+:3] = (sum > 4'd7) ? 3'd7 : sum[2:0];
      lshadows_d[r*3+:3] = (line_sum > 4'd7) ? 3'd7 : line_sum[2:0];
    end
    shadow_dup = (dup_sum > 5'd7) ? {HFH_EV_CNT_W{1'b1}} : dup_sum[HFH_EV_CNT_W-1:0];
  end

  // PROMOTIONS
  // A first packet that fails with a shadow hands the channel to a promotion. Its promoted
  // shadows, open ones and entries, are tentative unless a good shadow of it is not held in
  // an entry, so the failure or loss of the last tentative one ends the promotion. A first
  // packet held because it could not go direct starts a promotion of its own and is marked
  // in the same way.
  reg [L-1:0] promote_set;
  reg [L-1:0] tentative_set;
  reg [L-1:0] tentative_clear;
  reg [L-1:0] promote_start;  // the bad check of record r starts a promotion
  reg [L-1:0] untracked;  // record r has a good shadow outside the entries
  reg [L-1:0] pass;  // a promoted shadow of line l passed
  reg [L-1:0] pass_entry;  // and takes its line's entry as a tentative one
  reg [L-1:0] marks_clear;  // and clears the tentative marks of its channel
  reg lost_free;  // a promoted shadow outside the entries was reported lost
  reg lost_more;  // and another good one outside the entries is left
  reg [L-1:0] lost_retent;  // and the open promoted shadow of line l becomes tentative
  reg [HFH_CHANNELS-1:0] promo_more;  // more than one good shadow of the promotion is counted

  always @* begin : b_promote
    integer r;
    integer m;
    integer k;
    integer s;
    reg others;
    reg [2:0] count_left;

    promote_set   = {L{1'b0}};
    tentative_set = {L{1'b0}};
    for (r = 0; r < L; r = r + 1) begin
      rec_shadowed[r] = shadows_base[r*3+:3] != 3'd0;
      untracked[r] = shadows_base[r*3+:3] > tracked[r*3+:3];
      for (m = 0; m < L; m = m + 1) begin
        if (shadow_of[r*L+m] && !(hit[m] && f1_bad[m])) begin
          rec_shadowed[r] = 1'b1;
        end
        if (shadow_of[r*L+m] && hit[m] && !f1_bad[m] && ent_valid_q[m]) begin
          untracked[r] = 1'b1;
        end
      end
      promote_start[r] = fc_hit[r] && f1_bad[r] && rec_first[r] && rec_shadowed[r];
      for (m = 0; m < L; m = m + 1) begin
        if (shadow_of[r*L+m] && !hit[m] && promote_start[r]) begin
          promote_set[m]   = 1'b1;
          tentative_set[m] = !untracked[r];
        end
      end
    end
    for (m = 0; m < L; m = m + 1) begin
      if (line_keep[m] && dec_first_held[m] && !h1_own[m]) begin
        promote_set[m]   = 1'b1;
        tentative_set[m] = 1'b1;
      end
    end

    for (m = 0; m < L; m = m + 1) begin
      promote_fail[m] = hit[m] && f1_bad[m] && promoted_q[m] && !lost_open[m];
      promote_open[m] = open_q[m] && promoted_q[m] && !promote_fail[m] && !lost_open[m];
      pass[m] = hit[m] && !f1_bad[m] && promoted_q[m] && !lost_open[m];
      pass_entry[m] = pass[m] && former_q[m] && tentative_q[m] && !ent_valid_q[m];
      marks_clear[m] = pass[m] && !pass_entry[m];
    end

    lost_free = lost_none && !lost_pending && lost_promote;

    // Failure or loss of a tentative promoted shadow of a line
    for (m = 0; m < L; m = m + 1) begin
      others = 1'b0;
      tentative_clear[m] = 1'b0;
      for (k = 0; k < L; k = k + 1) begin
        if (channel_q[k*HFH_CH_W+:HFH_CH_W] == channel_q[m*HFH_CH_W+:HFH_CH_W]) begin
          if (k != m && open_q[k] && tentative_q[k] && !hit[k] && !lost_open[k]) begin
            others = 1'b1;
          end
          if (pass[k]) begin
            others = 1'b1;
          end
          if (marks_clear[k]) begin
            tentative_clear[m] = 1'b1;
          end
        end
      end
      for (s = 0; s < G; s = s + 1) begin
        if (ent_valid_q[s] && ent_promoted_q[s] && !lost_ent[s] &&
            ent_channel_q[s*HFH_CH_W+:HFH_CH_W] == channel_q[m*HFH_CH_W+:HFH_CH_W]) begin
          others = 1'b1;
        end
      end
      count_left = promo_count_q[channel_q[m*HFH_CH_W+:HFH_CH_W]*3+:3];
      if (lost_free && lost_channel_q == channel_q[m*HFH_CH_W+:HFH_CH_W]) begin
        others = others || count_left > 3'd1;
      end else begin
        others = others || count_left != 3'd0;
      end
      promote_drop[m] = ((hit[m] && f1_bad[m]) || lost_open[m]) && tentative_q[m] && !others;
    end

    // Loss of a promoted entry
    lost_drop = 1'b0;
    lost_drop_channel = {HFH_CH_W{1'b0}};
    for (s = 0; s < G; s = s + 1) begin
      if (lost_ent[s] && ent_promoted_q[s]) begin
        lost_drop = 1'b1;
        lost_drop_channel = ent_channel_q[s*HFH_CH_W+:HFH_CH_W];
      end
    end
    for (k = 0; k < L; k = k + 1) begin
      if (channel_q[k*HFH_CH_W+:HFH_CH_W] == lost_drop_channel &&
          ((open_q[k] && tentative_q[k] && !hit[k]) || pass[k])) begin
        lost_drop = 1'b0;
      end
    end
    for (s = 0; s < G; s = s + 1) begin
      if (ent_valid_q[s] && ent_promoted_q[s] && !lost_ent[s] &&
          ent_channel_q[s*HFH_CH_W+:HFH_CH_W] == lost_drop_channel) begin
        lost_drop = 1'b0;
      end
    end

    lost_wake = 1'b0;
    lost_wake_channel = lost_drop_channel;
    for (s = 0; s < G; s = s + 1) begin
      if (lost_ent[s] && ent_promoted_q[s]) begin
        lost_wake = 1'b1;
      end
    end
    for (m = 0; m < L; m = m + 1) begin
      if (lost_open[m] && promoted_q[m]) begin
        lost_wake = 1'b1;
        lost_wake_channel = channel_q[m*HFH_CH_W+:HFH_CH_W];
      end
    end

    // Loss of a promoted shadow outside the entries
    // Its promotion counted it as a good shadow that ends the promotion only with a grant.
    // While another counted one is left nothing changes. Otherwise, with no other promoted
    // shadow left, the channel returns to no state, and the open ones become tentative.
    lost_more = lost_free && promo_more[lost_channel_q];
    others = lost_more;
    for (k = 0; k < L; k = k + 1) begin
      lost_retent[k] = lost_free && !lost_more && open_q[k] && promoted_q[k] && !hit[k] &&
          channel_q[k*HFH_CH_W+:HFH_CH_W] == lost_channel_q;
      if (lost_retent[k] || (pass[k] && channel_q[k*HFH_CH_W+:HFH_CH_W] == lost_channel_q)) begin
        others = 1'b1;
      end
    end
    for (s = 0; s < G; s = s + 1) begin
      if (ent_valid_q[s] && ent_promoted_q[s] &&
          ent_channel_q[s*HFH_CH_W+:HFH_CH_W] == lost_channel_q) begin
        others = 1'b1;
      end
    end
    if (lost_free) begin
      lost_drop = !others;
      lost_drop_channel = lost_channel_q;
      lost_wake = 1'b1;
      lost_wake_channel = lost_channel_q;
    end
  end

  // LOST DROPS PER HEADER
  // lost_drop and lost_drop_channel compared with each stage 1 header's channel. Every
  // channel the drop can name is compared with the headers and with the blocking packets
  // in parallel, so no select of lost_drop_channel lies in front of the header decisions.
  reg [G-1:0] drop_ent;  // entry s names the channel and its drop stands
  reg free_others;  // the channel of an untracked loss keeps a promoted shadow

  always @* begin : b_lost_end
    integer i;
    integer k;
    integer s;
    integer t;
    reg later;
    reg blocked;

    for (s = 0; s < G; s = s + 1) begin
      later   = 1'b0;
      blocked = 1'b0;
      for (t = s + 1; t < G; t = t + 1) begin
        if (lost_ent[t] && ent_promoted_q[t]) begin
          later = 1'b1;
        end
      end
      for (k = 0; k < L; k = k + 1) begin
        if (channel_q[k*HFH_CH_W+:HFH_CH_W] == ent_channel_q[s*HFH_CH_W+:HFH_CH_W] &&
            ((open_q[k] && tentative_q[k] && !hit[k]) || pass[k])) begin
          blocked = 1'b1;
        end
      end
      for (t = 0; t < G; t = t + 1) begin
        if (ent_valid_q[t] && ent_promoted_q[t] && !lost_ent[t] &&
            ent_channel_q[t*HFH_CH_W+:HFH_CH_W] == ent_channel_q[s*HFH_CH_W+:HFH_CH_W]) begin
          blocked = 1'b1;
        end
      end
      drop_ent[s] = lost_ent[s] && ent_promoted_q[s] && !later && !blocked;
    end

    free_others = lost_more;
    for (k = 0; k < L; k = k + 1) begin
      if (lost_retent[k] || (pass[k] && channel_q[k*HFH_CH_W+:HFH_CH_W] == lost_channel_q)) begin
        free_others = 1'b1;
      end
    end
    for (s = 0; s < G; s = s + 1) begin
      if (ent_valid_q[s] && ent_promoted_q[s] &&
          ent_channel_q[s*HFH_CH_W+:HFH_CH_W] == lost_channel_q) begin
        free_others = 1'b1;
      end
    end

    for (i = 0; i < L; i = i + 1) begin
      lost_end[i] = 1'b0;
      for (s = 0; s < G; s = s + 1) begin
        if (drop_ent[s] && ent_channel_q[s*HFH_CH_W+:HFH_CH_W] == h1_channel[i*HFH_CH_W+:HFH_CH_W]) begin
          lost_end[i] = 1'b1;
        end
      end
      if (lost_free) begin
        lost_end[i] = !free_others && lost_channel_q == h1_channel[i*HFH_CH_W+:HFH_CH_W];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin : b_promote_regs
    integer l;

    if (!rst_n) begin
      promoted_q  <= {L{1'b0}};
      tentative_q <= {L{1'b0}};
      former_q    <= {L{1'b0}};
    end else if (clear) begin
      promoted_q  <= {L{1'b0}};
      tentative_q <= {L{1'b0}};
      former_q    <= {L{1'b0}};
    end else begin
      for (l = 0; l < L; l = l + 1) begin
        if (lost_retent[l]) begin
          tentative_q[l] <= 1'b1;
        end
        if (hit[l] || line_keep[l] || tentative_clear[l] || lost_open[l]) begin
          tentative_q[l] <= 1'b0;
        end
        if (hit[l] || line_keep[l] || lost_open[l]) begin
          promoted_q[l] <= 1'b0;
          former_q[l]   <= 1'b0;
        end
        if (promote_set[l]) begin
          promoted_q[l]  <= 1'b1;
          tentative_q[l] <= tentative_set[l];
          former_q[l]    <= !line_keep[l];
        end
      end
    end
  end

  // PROMOTION COUNTS
  // A promotion that starts with a good shadow outside the entries keeps no entry, and
  // counts its winner's good shadows instead, each packet once. A promoted shadow that
  // passes outside an entry clears the channel's tentative marks and frees its promoted
  // entries, so it and those entries join the count.
  reg [HFH_CHANNELS*4-1:0] promo_add;

  always @* begin : b_promo_more
    integer c;

    for (c = 0; c < HFH_CHANNELS; c = c + 1) begin
      promo_more[c] = promo_count_q[c*3+1+:2] != 2'b00;
    end
  end

  always @* begin : b_promo_add
    integer c;
    integer m;
    integer s;
    reg [3:0] add;
    reg cleared;

    for (c = 0; c < HFH_CHANNELS; c = c + 1) begin
      add = 4'd0;
      cleared = 1'b0;
      for (m = 0; m < L; m = m + 1) begin
        if (marks_clear[m] && channel_q[m*HFH_CH_W+:HFH_CH_W] == c[HFH_CH_W-1:0]) begin
          add = add + 4'd1;
          cleared = 1'b1;
        end
      end
      for (s = 0; s < G; s = s + 1) begin
        if (cleared && ent_valid_q[s] && ent_promoted_q[s] && !lost_ent[s] &&
            ent_channel_q[s*HFH_CH_W+:HFH_CH_W] == c[HFH_CH_W-1:0]) begin
          add = add + 4'd1;
        end
      end
      promo_add[c*4+:4] = add;
    end
  end

  always @(posedge clk or negedge rst_n) begin : b_promo_count
    integer c;
    integer r;
    reg [3:0] start;
    reg [4:0] count;

    if (!rst_n) begin
      promo_count_q <= {(HFH_CHANNELS * 3) {1'b0}};
    end else if (clear) begin
      promo_count_q <= {(HFH_CHANNELS * 3) {1'b0}};
    end else begin
      for (c = 0; c < HFH_CHANNELS; c = c + 1) begin
        count = {2'b00, promo_count_q[c*3+:3]} + {1'b0, promo_add[c*4+:4]};
        if (lost_free && lost_channel_q == c[HFH_CH_W-1:0] && count != 5'd0) begin
          count = count - 5'd1;
        end
        if (!chan_promote[c]) begin
          promo_count_q[c*3+:3] <= 3'd0;
        end else begin
          promo_count_q[c*3+:3] <= (count > 5'd7) ? 3'd7 : count[2:0];
        end
      end
      for (r = 0; r < L; r = r + 1) begin
        start = {1'b0, lshadows_base[r*3+:3]} + {1'b0, late_count[r*3+:3]};
        if (promote_start[r]) begin
          promo_count_q[rec_channel[r*HFH_CH_W+:HFH_CH_W]*3+:3] <= !untracked[r] ? 3'd0 :
              (start > 4'd7) ? 3'd7 : start[2:0];
        end
      end
    end
  end

  // STALE CANDIDATES
  // Hold withholds a channel from the cycle after a promotion starts or a promoted shadow
  // passes until that shadow is placed, but a candidate it offered before may lie above the
  // shadow. Such a candidate is answered HOLD, whether it is decided in the cycle of the
  // event (promote_open and the decision), in the next one, or later from the port.
  reg [L-1:0] event_q;
  reg [L*HFH_CH_W-1:0] event_channel_q;
  reg port_stale_q;
  reg cand_stale_q;
  reg event_cand;
  reg event_port;

  always @* begin : b_stale
    integer l;

    event_cand = 1'b0;
    event_port = 1'b0;
    for (l = 0; l < L; l = l + 1) begin
      if (event_q[l] && event_channel_q[l*HFH_CH_W+:HFH_CH_W] == h1_channel[0+:HFH_CH_W]) begin
        event_cand = 1'b1;
      end
      if (event_q[l] && event_channel_q[l*HFH_CH_W+:HFH_CH_W] == hold_cand_channel) begin
        event_port = hold_cand_valid;
      end
    end
  end

  assign cand_stale = cand_stale_q || event_cand;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_q <= {L{1'b0}};
      port_stale_q <= 1'b0;
      cand_stale_q <= 1'b0;
    end else if (clear) begin
      event_q <= {L{1'b0}};
      port_stale_q <= 1'b0;
      cand_stale_q <= 1'b0;
    end else begin
      event_q <= pass | promote_start;
      port_stale_q <= (port_stale_q || event_port) && !(hold_cand_valid && hold_cand_ready);
      cand_stale_q <= (port_stale_q || event_port) && hold_cand_valid && hold_cand_ready;
    end
  end

  always @(posedge clk or negedge rst_n) begin : b_event_channel
    integer l;

    if (!rst_n) begin
      event_channel_q <= {(L * HFH_CH_W) {1'b0}};
    end else begin
      for (l = 0; l < L; l = l + 1) begin
        event_channel_q[l*HFH_CH_W+:HFH_CH_W] <= pass[l] ? channel_q[l*HFH_CH_W+:HFH_CH_W] :
            rec_channel[l*HFH_CH_W+:HFH_CH_W];
      end
    end
  end

  // GOOD-SHADOW ENTRIES
  // An entry is written only when it was free at the start of the cycle. The write of a
  // shadow decided in this cycle selects late, after the decision, and every other update
  // is early.
  reg [G-1:0] ent_valid_d;
  reg [G*H_W-1:0] ent_handle_d;
  reg [G*HFH_LINE_W-1:0] ent_line_d;
  reg [G-1:0] ent_promoted_d;
  reg [G*HFH_CH_W-1:0] ent_channel_d;
  reg [G-1:0] ent_counted_d;
  reg [G-1:0] dec_good;  // a shadow decided with its check passed
  reg [G*H_W-1:0] dec_good_handle;
  reg [G*HFH_LINE_W-1:0] dec_good_line;

  always @* begin : b_entries
    integer s;
    integer r;
    integer k;
    reg [HFH_LINE_W-1:0] line;
    reg [HFH_CH_W-1:0] channel;

    ent_valid_d = ent_valid_q;
    ent_handle_d = ent_handle_q;
    ent_line_d = ent_line_q;
    ent_promoted_d = ent_promoted_q;
    ent_channel_d = ent_channel_q;
    ent_counted_d = ent_counted_q;

    // ENTRIES IN USE
    for (s = 0; s < G; s = s + 1) begin
      line = ent_line_q[s*HFH_LINE_W+:HFH_LINE_W];
      channel = ent_channel_q[s*HFH_CH_W+:HFH_CH_W];
      if (!ent_promoted_q[s]) begin
        for (r = 0; r < L; r = r + 1) begin
          if (line == r[HFH_LINE_W-1:0] && fc_hit[r]) begin
            ent_valid_d[s] = promote_start[r] && !untracked[r];
            ent_promoted_d[s] = 1'b1;
            ent_channel_d[s*HFH_CH_W+:HFH_CH_W] = rec_channel[r*HFH_CH_W+:HFH_CH_W];
          end
        end
      end else begin
        if (!chan_promote[channel]) begin
          ent_valid_d[s] = 1'b0;
        end
        for (k = 0; k < L; k = k + 1) begin
          if (marks_clear[k] && channel_q[k*HFH_CH_W+:HFH_CH_W] == channel) begin
            ent_valid_d[s] = 1'b0;
          end
        end
      end
      if (lost_ent[s] || !ent_valid_q[s]) begin
        ent_valid_d[s] = 1'b0;
      end
    end

    // FREE ENTRIES OF THE LINES
    for (s = 0; s < L; s = s + 1) begin
      if (!ent_valid_q[s]) begin
        ent_handle_d[s*H_W+:H_W] = handle_q[s*H_W+:H_W];
        ent_channel_d[s*HFH_CH_W+:HFH_CH_W] = channel_q[s*HFH_CH_W+:HFH_CH_W];
        for (r = 0; r < L; r = r + 1) begin
          if (shadow_of[r*L+s] && hit[s] && !f1_bad[s]) begin
            ent_valid_d[s] = !fc_hit[r] || (promote_start[r] && !untracked[r]);
            ent_line_d[s*HFH_LINE_W+:HFH_LINE_W] = r[HFH_LINE_W-1:0];
            ent_promoted_d[s] = fc_hit[r];
            ent_counted_d[s] = 1'b1;
          end
        end
        if (pass_entry[s]) begin
          ent_valid_d[s] = 1'b1;
          ent_promoted_d[s] = 1'b1;
        end
      end
    end
  end

  // Shadows decided with a good check, one per line and one for slot 0
  always @* begin : b_dec_good
    integer i;

    for (i = 0; i < L; i = i + 1) begin
      dec_good[i] = dec_shadow[i] && good_now[i] && !(i == 0 && (h1_fix || h1_cand));
      dec_good_handle[i*H_W+:H_W] = hold_hdl_handle[i*H_W+:H_W];
      dec_good_line[i*HFH_LINE_W+:HFH_LINE_W] = dec_winner_line[i*HFH_LINE_W+:HFH_LINE_W];
    end
    dec_good[L] = (h1_fix || h1_cand) && dec_shadow[0] && good_now[0] && !cand_defer;
    dec_good_handle[L*H_W+:H_W] = h1_fix ? hold_hdl_handle[L*H_W+:H_W] : h1_cand_handle;
    dec_good_line[L*HFH_LINE_W+:HFH_LINE_W] = dec_winner_line[0+:HFH_LINE_W];
  end

  always @(posedge clk or negedge rst_n) begin : b_entry_regs
    integer s;

    if (!rst_n) begin
      ent_valid_q <= {G{1'b0}};
      ent_promoted_q <= {G{1'b0}};
      ent_counted_q <= {G{1'b0}};
    end else if (clear) begin
      ent_valid_q <= {G{1'b0}};
      ent_promoted_q <= {G{1'b0}};
      ent_counted_q <= {G{1'b0}};
    end else begin
      for (s = 0; s < G; s = s + 1) begin
        if (!ent_valid_q[s] && dec_good[s]) begin
          ent_valid_q[s] <= 1'b1;
          ent_promoted_q[s] <= 1'b0;
          ent_counted_q[s] <= s < L || h1_fix || !cand_marked;
        end else begin
          ent_valid_q[s] <= ent_valid_d[s];
          ent_promoted_q[s] <= ent_promoted_d[s];
          ent_counted_q[s] <= ent_counted_d[s];
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin : b_entry_fields
    integer s;

    if (!rst_n) begin
      ent_handle_q <= {(G * H_W) {1'b0}};
      ent_line_q <= {(G * HFH_LINE_W) {1'b0}};
      ent_channel_q <= {(G * HFH_CH_W) {1'b0}};
    end else begin
      ent_channel_q <= ent_channel_d;
      for (s = 0; s < G; s = s + 1) begin
        if (!ent_valid_q[s] && dec_good[s]) begin
          ent_handle_q[s*H_W+:H_W] <= dec_good_handle[s*H_W+:H_W];
          ent_line_q[s*HFH_LINE_W+:HFH_LINE_W] <= dec_good_line[s*HFH_LINE_W+:HFH_LINE_W];
        end else begin
          ent_handle_q[s*H_W+:H_W] <= ent_handle_d[s*H_W+:H_W];
          ent_line_q[s*HFH_LINE_W+:HFH_LINE_W] <= ent_line_d[s*HFH_LINE_W+:HFH_LINE_W];
        end
      end
    end
  end

  // SHADOW MARKS
  // Hold can offer a good shadow that is already counted, and offer the same head again
  // after every wake-up, so a packet is marked when it is taken or answered as a shadow and
  // an offer counts only an unmarked one. A take of the handle for a new packet rewrites it.
  // The writes are registered and applied one cycle later, so the late decisions drive a
  // few flops instead of every mark, and the candidate's read takes the registered writes
  // through a bypass.
  reg [L-1:0] mark_valid_q;
  reg [L-1:0] mark_value_q;
  reg [L*H_W-1:0] mark_handle_q;

  always @* begin : b_cand_marked
    integer l;

    cand_marked = marked_q[h1_cand_handle];
    for (l = 0; l < L; l = l + 1) begin
      if (mark_valid_q[l] && mark_handle_q[l*H_W+:H_W] == h1_cand_handle) begin
        cand_marked = mark_value_q[l];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin : b_mark_writes
    if (!rst_n) begin
      mark_valid_q <= {L{1'b0}};
    end else if (clear) begin
      mark_valid_q <= {L{1'b0}};
    end else begin
      mark_valid_q <= line_keep | {{(L - 1) {1'b0}},
          fix_keep || (h1_cand && dec_shadow[0] && !cand_defer)};
    end
  end

  always @(posedge clk or negedge rst_n) begin : b_mark_fields
    if (!rst_n) begin
      mark_value_q  <= {L{1'b0}};
      mark_handle_q <= {(L * H_W) {1'b0}};
    end else begin
      mark_value_q <= dec_shadow;
      mark_handle_q <= hold_hdl_handle[L*H_W-1:0];
      if (h1_fix) begin
        mark_handle_q[0+:H_W] <= hold_hdl_handle[L*H_W+:H_W];
      end else if (h1_cand) begin
        mark_handle_q[0+:H_W] <= h1_cand_handle;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin : b_marks
    integer l;

    if (!rst_n) begin
      marked_q <= {HFH_HANDLES{1'b0}};
    end else if (clear) begin
      marked_q <= {HFH_HANDLES{1'b0}};
    end else begin
      for (l = 0; l < L; l = l + 1) begin
        if (mark_valid_q[l]) begin
          marked_q[mark_handle_q[l*H_W+:H_W]] <= mark_value_q[l];
        end
      end
    end
  end

  // HANDLE MATCHES OF LOST REPORTS
  // A report's handle is compared on entry with the handles that the line records and the
  // entries take in the same cycle, and only the matches are registered, so the lost terms
  // of the next cycle start without a handle compare.
  reg [L-1:0] hold_match;  // ready handle of line l
  reg [L-1:0] line_match;
  reg [G-1:0] ent_match;
  reg fix_match;
  reg cand_match;

  always @* begin : b_lost_match
    integer l;
    integer s;

    for (l = 0; l < L; l = l + 1) begin
      hold_match[l] = hold_hdl_handle[l*H_W+:H_W] == hold_shadow_lost_handle;
      line_match[l] = handle_q[l*H_W+:H_W] == hold_shadow_lost_handle;
    end
    for (s = 0; s < G; s = s + 1) begin
      ent_match[s] = ent_handle_q[s*H_W+:H_W] == hold_shadow_lost_handle;
    end
    fix_match  = hold_hdl_handle[L*H_W+:H_W] == hold_shadow_lost_handle;
    cand_match = h1_cand_handle == hold_shadow_lost_handle;
  end

  always @(posedge clk or negedge rst_n) begin : b_lost_match_regs
    integer l;
    integer s;

    if (!rst_n) begin
      lost_line_match_q <= {L{1'b0}};
      lost_ent_match_q  <= {G{1'b0}};
    end else begin
      for (l = 0; l < L; l = l + 1) begin
        lost_line_match_q[l] <= line_keep[l] ? hold_match[l] : line_match[l];
      end
      for (s = 0; s < L; s = s + 1) begin
        if (!ent_valid_q[s] && dec_good[s]) begin
          lost_ent_match_q[s] <= hold_match[s];
        end else if (!ent_valid_q[s]) begin
          lost_ent_match_q[s] <= line_match[s];
        end else begin
          lost_ent_match_q[s] <= ent_match[s];
        end
      end
      if (!ent_valid_q[L] && dec_good[L]) begin
        lost_ent_match_q[L] <= h1_fix ? fix_match : cand_match;
      end else begin
        lost_ent_match_q[L] <= ent_match[L];
      end
    end
  end

  // RECORDS
  always @(posedge clk or negedge rst_n) begin : b_records
    integer l;

    if (!rst_n) begin
      open_q <= {L{1'b0}};
      own_q <= {L{1'b0}};
      fix_q <= 1'b0;
      shadows_q <= {(L * 3) {1'b0}};
      lshadows_q <= {(L * 3) {1'b0}};
      freed_q <= {L{1'b0}};
    end else if (clear) begin
      open_q <= {L{1'b0}};
      own_q <= {L{1'b0}};
      fix_q <= 1'b0;
      shadows_q <= {(L * 3) {1'b0}};
      lshadows_q <= {(L * 3) {1'b0}};
      freed_q <= {L{1'b0}};
    end else begin
      freed_q <= freed_q | freed_set;
      for (l = 0; l < L; l = l + 1) begin
        if (line_keep[l] || (cand_mark && cand_line == l[HFH_LINE_W-1:0])) begin
          freed_q[l] <= 1'b0;
        end
      end
      shadows_q <= shadows_d;
      lshadows_q <= lshadows_d;
      for (l = 0; l < L; l = l + 1) begin
        if (hit[l]) begin
          open_q[l] <= 1'b0;
        end
        if (line_keep[l] && !h1_own[l]) begin
          open_q[l] <= 1'b1;
        end
      end
      own_q <= line_keep & h1_own;
      fix_q <= fix_keep;
    end
  end

  always @(posedge clk or negedge rst_n) begin : b_record_fields
    integer l;

    if (!rst_n) begin
      tag_q <= {(L * HFH_TAG_W) {1'b0}};
      handle_q <= {(L * H_W) {1'b0}};
      new_q <= {L{1'b0}};
      channel_q <= {(L * HFH_CH_W) {1'b0}};
      shadow_q <= {L{1'b0}};
      winner_line_q <= {(L * HFH_LINE_W) {1'b0}};
      winner_q <= {(L * H_W) {1'b0}};
      own_bad_q <= {L{1'b0}};
      arb_dec_handle <= {(L * H_W) {1'b0}};
      arb_dec_first <= {L{1'b0}};
      fix_dec_handle <= {H_W{1'b0}};
    end else begin
      for (l = 0; l < L; l = l + 1) begin
        if (line_keep[l]) begin
          tag_q[l*HFH_TAG_W+:HFH_TAG_W] <= h1_tag[l*HFH_TAG_W+:HFH_TAG_W];
          handle_q[l*H_W+:H_W] <= hold_hdl_handle[l*H_W+:H_W];
          new_q[l] <= dec_new[l];
          channel_q[l*HFH_CH_W+:HFH_CH_W] <= h1_channel[l*HFH_CH_W+:HFH_CH_W];
          shadow_q[l] <= dec_shadow[l];
          winner_line_q[l*HFH_LINE_W+:HFH_LINE_W] <= dec_winner_line[l*HFH_LINE_W+:HFH_LINE_W];
          winner_q[l*H_W+:H_W] <= dec_winner[l*H_W+:H_W];
        end
        if (shadow_clear[l] || lost_open[l]) begin
          shadow_q[l] <= 1'b0;
        end
        // An offered shadow with its check open becomes the winner's shadow in its line's
        // kept record.
        if (cand_mark && cand_line == l[HFH_LINE_W-1:0]) begin
          shadow_q[l] <= 1'b1;
          winner_line_q[l*HFH_LINE_W+:HFH_LINE_W] <= dec_winner_line[0+:HFH_LINE_W];
          winner_q[l*H_W+:H_W] <= dec_winner[0+:H_W];
        end
      end
      own_bad_q <= h1_own_bad;
      arb_dec_handle <= hold_hdl_handle[L*H_W-1:0];
      arb_dec_first <= h1_valid & dec_first_held;
      fix_dec_handle <= hold_hdl_handle[L*H_W+:H_W];
    end
  end

  // CHECK RESULTS
  // A check that comes with its own header, and the good check of a rebuilt packet, leave
  // one cycle after the decision, so hold always has the decision first.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_res_valid <= {S{1'b0}};
    end else if (clear) begin
      arb_res_valid <= {S{1'b0}};
    end else begin
      arb_res_valid <= {fix_q, hit | own_q};
    end
  end

  always @(posedge clk or negedge rst_n) begin : b_res_fields
    integer l;

    if (!rst_n) begin
      arb_res_bad <= {S{1'b0}};
      arb_res_handle <= {(S * H_W) {1'b0}};
    end else begin
      for (l = 0; l < L; l = l + 1) begin
        if (hit[l]) begin
          arb_res_bad[l] <= f1_bad[l];
          arb_res_handle[l*H_W+:H_W] <= handle_q[l*H_W+:H_W];
        end else begin
          arb_res_bad[l] <= own_bad_q[l];
          arb_res_handle[l*H_W+:H_W] <= arb_dec_handle[l*H_W+:H_W];
        end
      end
      arb_res_bad[S-1] <= 1'b0;
      arb_res_handle[L*H_W+:H_W] <= fix_dec_handle;
    end
  end

endmodule
