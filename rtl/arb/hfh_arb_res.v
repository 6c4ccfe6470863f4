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
    arb_dec_handle,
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
  output reg [L-1:0] promote_open;  // line l keeps a promoted shadow whose check is open
  output reg [L-1:0] promote_drop;  // the last tentative shadow of the channel failed
  output reg [L-1:0] promote_fail;  // a promoted shadow of line l failed

  // TO THE HOLD UNIT
  output reg [L*H_W-1:0] arb_dec_handle;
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
  reg [L-1:0] freed_q;  // the kept packet is a shadow whose winner passed
  reg [L-1:0] promoted_q;  // a shadow of a first packet that failed
  reg [L-1:0] tentative_q;  // promoted while no shadow of that winner had passed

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

  // SHADOW COUNTS
  // A shadow is a duplicate once both its winner's check and its own check have passed, and
  // it is counted in the cycle the later of the two is applied. A record counts the shadows
  // of its winner that passed first. A kept packet whose check is open remembers its winner,
  // and whether that winner has passed.
  reg [L*3-1:0] shadows_d;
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
        shadow_of[r*L+m] = open_q[m] && shadow_q[m] && !freed_q[m] && rec_valid[r] &&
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
    reg [2:0] late;
    reg [3:0] sum;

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
      if (hit[m] && !f1_bad[m] && shadow_q[m] && freed_q[m]) begin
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
      for (i = 0; i < L; i = i + 1) begin
        if (dec_shadow[i] && good_now[i] && !(i == 0 && h1_cand && cand_defer) &&
            dec_winner_line[i*HFH_LINE_W+:HFH_LINE_W] == r[HFH_LINE_W-1:0]) begin
          gain = gain + 3'd1;
        end
      end
      if (fc_hit[r] && !f1_bad[r]) begin
        dup_sum = dup_sum + {{(HFH_EV_CNT_W - 2) {1'b0}}, 1'b0, shadows_q[r*3+:3]} +
            {{(HFH_EV_CNT_W - 2) {1'b0}}, 1'b0, late};
      end
      if (fc_hit[r] || rec_set[r]) begin
        sum = {1'b0, gain};
      end else begin
        sum = {1'b0, shadows_q[r*3+:3]} + {1'b0, gain};
      end
      shadows_d[r*3+:3] = (sum > 4'd7) ? 3'd7 : sum[2:0];
    end
    shadow_dup = (dup_sum > 5'd7) ? {HFH_EV_CNT_W{1'b1}} : dup_sum[HFH_EV_CNT_W-1:0];
  end

  // PROMOTIONS
  // A first packet that fails with a shadow hands the channel to a promotion. Its open
  // shadows are marked promoted, and tentative while none of its shadows has passed, so
  // the failure of the last tentative one ends the promotion. A first packet held because
  // it could not go direct starts a promotion of its own and is marked in the same way.
  reg [L-1:0] promote_set;
  reg [L-1:0] tentative_set;
  reg [L-1:0] tentative_clear;

  always @* begin : b_promote
    integer r;
    integer m;
    integer k;
    reg good_seen;
    reg others;

    promote_set   = {L{1'b0}};
    tentative_set = {L{1'b0}};
    for (r = 0; r < L; r = r + 1) begin
      rec_shadowed[r] = shadows_q[r*3+:3] != 3'd0;
      good_seen = shadows_q[r*3+:3] != 3'd0;
      for (m = 0; m < L; m = m + 1) begin
        if (shadow_of[r*L+m] && !(hit[m] && f1_bad[m])) begin
          rec_shadowed[r] = 1'b1;
        end
        if (shadow_of[r*L+m] && hit[m] && !f1_bad[m]) begin
          good_seen = 1'b1;
        end
      end
      for (m = 0; m < L; m = m + 1) begin
        if (shadow_of[r*L+m] && !hit[m] && fc_hit[r] && f1_bad[r] && rec_first[r]) begin
          promote_set[m]   = 1'b1;
          tentative_set[m] = !good_seen;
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
      promote_open[m] = open_q[m] && promoted_q[m] && !hit[m];
      promote_fail[m] = hit[m] && f1_bad[m] && promoted_q[m];
    end
    for (m = 0; m < L; m = m + 1) begin
      others = 1'b0;
      tentative_clear[m] = 1'b0;
      for (k = 0; k < L; k = k + 1) begin
        if (channel_q[k*HFH_CH_W+:HFH_CH_W] == channel_q[m*HFH_CH_W+:HFH_CH_W]) begin
          if (k != m && open_q[k] && tentative_q[k] && !hit[k]) begin
            others = 1'b1;
          end
          if (hit[k] && !f1_bad[k] && promoted_q[k]) begin
            others = 1'b1;
            tentative_clear[m] = 1'b1;
          end
        end
      end
      promote_drop[m] = hit[m] && f1_bad[m] && tentative_q[m] && !others;
    end
  end

  always @(posedge clk or negedge rst_n) begin : b_promote_regs
    integer l;

    if (!rst_n) begin
      promoted_q  <= {L{1'b0}};
      tentative_q <= {L{1'b0}};
    end else if (clear) begin
      promoted_q  <= {L{1'b0}};
      tentative_q <= {L{1'b0}};
    end else begin
      for (l = 0; l < L; l = l + 1) begin
        if (hit[l] || line_keep[l] || tentative_clear[l]) begin
          tentative_q[l] <= 1'b0;
        end
        if (hit[l] || line_keep[l]) begin
          promoted_q[l] <= 1'b0;
        end
        if (promote_set[l]) begin
          promoted_q[l]  <= 1'b1;
          tentative_q[l] <= tentative_set[l];
        end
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
      freed_q <= {L{1'b0}};
    end else if (clear) begin
      open_q <= {L{1'b0}};
      own_q <= {L{1'b0}};
      fix_q <= 1'b0;
      shadows_q <= {(L * 3) {1'b0}};
      freed_q <= {L{1'b0}};
    end else begin
      freed_q <= freed_q | freed_set;
      for (l = 0; l < L; l = l + 1) begin
        if (line_keep[l] || (cand_mark && cand_line == l[HFH_LINE_W-1:0])) begin
          freed_q[l] <= 1'b0;
        end
      end
      shadows_q <= shadows_d;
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
        if (shadow_clear[l]) begin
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
