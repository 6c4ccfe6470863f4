// Lane admission reports: the first sequence of every direct packet and the E of a diversion.

module hfh_arb_admit (
    clk,
    rst_n,
    clear,
    push_valid,
    push_seq,
    push_top,
    push_record,
    push_line,
    push_tag,
    push_cancel,
    rec_valid,
    rec_tag,
    rec_deliver,
    rec_hold,
    fc_bad_hit,
    msg_admit_valid,
    msg_admit_divert,
    msg_admit_index,
    msg_admit_channel,
    block_channel,
    divert_apply,
    divert_channel,
    divert_value,
    divert_record,
    queue_empty,
    queue_full
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hfh_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam L = HFH_LINES;
  localparam M = HFH_LANES;
  localparam DEPTH = 16;  // direct packets of one lane not yet reported
  localparam PTR_W = 4;

  // QUEUE ENTRY FIELDS
  localparam E_SEQ = 0;
  localparam E_TOP = E_SEQ + HFH_SEQ_W;
  localparam E_RECORD = E_TOP + 3;
  localparam E_LINE = E_RECORD + 1;
  localparam E_TAG = E_LINE + HFH_LINE_W;
  localparam E_CANCEL = E_TAG + HFH_TAG_W;
  localparam E_W = E_CANCEL + 1;

  input wire clk;
  input wire rst_n;
  input wire clear;

  // DIRECT DECISIONS, WRITTEN AT THE END OF STAGE 1
  input wire [M-1:0] push_valid;
  input wire [M*HFH_SEQ_W-1:0] push_seq;  // s of the packet, modulo 2^64
  input wire [M*3-1:0] push_top;
  input wire [M-1:0] push_record;  // the packet is its line's pending winner
  input wire [M*HFH_LINE_W-1:0] push_line;
  input wire [M*HFH_TAG_W-1:0] push_tag;
  input wire [M-1:0] push_cancel;  // its own check failed with its header

  // PENDING WINNERS
  input wire [L-1:0] rec_valid;
  input wire [L*HFH_TAG_W-1:0] rec_tag;
  input wire [L-1:0] rec_deliver;
  input wire [L-1:0] rec_hold;
  input wire [L-1:0] fc_bad_hit;  // the record of line l fails its check this cycle

  // ADMISSION REPORTS
  input wire [M-1:0] msg_admit_valid;
  input wire [M-1:0] msg_admit_divert;
  input wire [M*HFH_CNT_W-1:0] msg_admit_index;
  input wire [M*HFH_CH_W-1:0] msg_admit_channel;

  // DIVERSION APPLIED TO THE CHANNEL STATE
  input wire block_channel;  // a frame check or header writes the diversion's channel now
  output wire divert_apply;
  output reg [HFH_CH_W-1:0] divert_channel;
  output reg [HFH_SEQ_W-1:0] divert_value;
  output reg [L-1:0] divert_record;
  output wire [M-1:0] queue_empty;  // read by the bound checker
  output wire [M-1:0] queue_full;

  // DIRECT PACKETS PER LANE
  reg [M*E_W-1:0] head;
  reg [  M*L-1:0] mark;  // newest entry of lane m is the failed record of line l

  genvar gm;
  generate
    for (gm = 0; gm < M; gm = gm + 1) begin : g_lane
      reg [E_W-1:0] entry_q[0:DEPTH-1];
      reg [PTR_W-1:0] wr_q;
      reg [PTR_W-1:0] rd_q;
      reg [PTR_W:0] count_q;
      wire [PTR_W-1:0] newest = wr_q - 1'b1;
      wire push = push_valid[gm];
      wire pop = msg_admit_valid[gm] && count_q != {(PTR_W + 1) {1'b0}};
      wire cancel_newest = |mark[gm*L+:L] && count_q != {(PTR_W + 1) {1'b0}};
      wire [E_W-1:0] push_entry = {
        push_cancel[gm],
        push_tag[gm*HFH_TAG_W+:HFH_TAG_W],
        push_line[gm*HFH_LINE_W+:HFH_LINE_W],
        push_record[gm],
        push_top[gm*3+:3],
        push_seq[gm*HFH_SEQ_W+:HFH_SEQ_W]
      };

      always @* begin : b_mark
        integer l;
        reg [E_W-1:0] top_entry;

        // A pending winner is the newest direct packet of its lane, so only that entry can
        // belong to a failed record.
        top_entry = entry_q[newest];
        for (l = 0; l < L; l = l + 1) begin
          mark[gm*L+l] = fc_bad_hit[l] && rec_valid[l] && top_entry[E_RECORD] &&
              top_entry[E_LINE+:HFH_LINE_W] == l[HFH_LINE_W-1:0] &&
              top_entry[E_TAG+:HFH_TAG_W] == rec_tag[l*HFH_TAG_W+:HFH_TAG_W] &&
              ((gm < L && rec_deliver[l] && gm == l) || (gm == HFH_LANES - 1 && rec_hold[l]));
        end
        head[gm*E_W+:E_W] = entry_q[rd_q];
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wr_q <= {PTR_W{1'b0}};
          rd_q <= {PTR_W{1'b0}};
          count_q <= {(PTR_W + 1) {1'b0}};
        end else if (clear) begin
          wr_q <= {PTR_W{1'b0}};
          rd_q <= {PTR_W{1'b0}};
          count_q <= {(PTR_W + 1) {1'b0}};
        end else begin
          if (push) begin
            wr_q <= wr_q + 1'b1;
          end
          if (pop) begin
            rd_q <= rd_q + 1'b1;
          end
          count_q <= count_q + {{PTR_W{1'b0}}, push} - {{PTR_W{1'b0}}, pop};
        end
      end

      always @(posedge clk) begin
        if (cancel_newest) begin
          entry_q[newest][E_CANCEL] <= 1'b1;
        end
        if (push) begin
          entry_q[wr_q] <= push_entry;
        end
      end

      assign queue_empty[gm] = count_q == {(PTR_W + 1) {1'b0}};
      assign queue_full[gm]  = count_q == DEPTH[PTR_W:0];
    end
  endgenerate

  // DIVERSIONS PER LANE
  // The E of a diversion is s + index at the width of the profile, worked out from the
  // queue head in the cycle of the report.
  reg [M-1:0] wait_q;
  reg [M*HFH_SEQ_W-1:0] wait_value_q;
  reg [M*HFH_CH_W-1:0] wait_channel_q;
  reg [M-1:0] wait_record_q;
  reg [M*HFH_LINE_W-1:0] wait_line_q;
  reg [M*HFH_TAG_W-1:0] wait_tag_q;
  reg [M-1:0] arrive;
  reg [M-1:0] wait_live;

  // The applied diversion is taken from the waiting lanes, lowest first, one per cycle.
  reg apply_q;
  reg [HFH_LINE_W-1:0] apply_line_q;
  reg [HFH_TAG_W-1:0] apply_tag_q;
  reg apply_record_q;
  reg apply_live;
  reg [M-1:0] pick;
  reg [2:0] pick_index;
  wire apply_free;

  // A diversion of a pending winner whose bad check is applied is dropped wherever it
  // waits, because the restore of E must stand.
  function failed;
    input record;
    input [HFH_LINE_W-1:0] line;
    input [HFH_TAG_W-1:0] tag;
    input [L-1:0] bad_hit;
    input [L-1:0] valid;
    input [L*HFH_TAG_W-1:0] tags;
    integer l;
    begin
      failed = 1'b0;
      for (l = 0; l < L; l = l + 1) begin
        if (record && bad_hit[l] && valid[l] && line == l[HFH_LINE_W-1:0] &&
            tag == tags[l*HFH_TAG_W+:HFH_TAG_W]) begin
          failed = 1'b1;
        end
      end
    end
  endfunction

  always @* begin : b_arrive
    integer m;
    reg [E_W-1:0] entry;

    for (m = 0; m < M; m = m + 1) begin
      entry = head[m*E_W+:E_W];
      arrive[m] = msg_admit_valid[m] && msg_admit_divert[m] && !queue_empty[m] &&
          !entry[E_CANCEL] && !failed(
        entry[E_RECORD],
        entry[E_LINE+:HFH_LINE_W],
        entry[E_TAG+:HFH_TAG_W],
        fc_bad_hit,
        rec_valid,
        rec_tag
      );
      wait_live[m] = wait_q[m] && !failed(
        wait_record_q[m],
        wait_line_q[m*HFH_LINE_W+:HFH_LINE_W],
        wait_tag_q[m*HFH_TAG_W+:HFH_TAG_W],
        fc_bad_hit,
        rec_valid,
        rec_tag
      );
    end
    apply_live = apply_q &&
        !failed(apply_record_q, apply_line_q, apply_tag_q, fc_bad_hit, rec_valid, rec_tag);
  end

  assign divert_apply = apply_live && !block_channel;
  assign apply_free   = !apply_live || divert_apply;

  always @* begin : b_pick
    integer m;

    pick = {M{1'b0}};
    pick_index = 3'd0;
    for (m = M - 1; m >= 0; m = m - 1) begin
      if (wait_live[m]) begin
        pick = {M{1'b0}};
        pick[m] = 1'b1;
        pick_index = m[2:0];
      end
    end
  end

  always @* begin : b_record
    integer l;

    for (l = 0; l < L; l = l + 1) begin
      divert_record[l] = divert_apply && apply_record_q && rec_valid[l] &&
          apply_line_q == l[HFH_LINE_W-1:0] && rec_tag[l*HFH_TAG_W+:HFH_TAG_W] == apply_tag_q;
    end
  end

  always @(posedge clk or negedge rst_n) begin : b_wait
    integer m;

    if (!rst_n) begin
      wait_q  <= {M{1'b0}};
      apply_q <= 1'b0;
    end else if (clear) begin
      wait_q  <= {M{1'b0}};
      apply_q <= 1'b0;
    end else begin
      wait_q <= wait_live;
      if (apply_free) begin
        apply_q <= |wait_live;
        wait_q  <= wait_live & ~pick;
      end else begin
        apply_q <= apply_live;
      end
      for (m = 0; m < M; m = m + 1) begin
        if (arrive[m]) begin
          wait_q[m] <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin : b_wait_fields
    integer m;
    reg [E_W-1:0] entry;
    reg [HFH_SEQ_W-1:0] mask;

    for (m = 0; m < M; m = m + 1) begin
      entry = head[m*E_W+:E_W];
      mask  = {HFH_SEQ_W{1'b1}} >> {3'd7 - entry[E_TOP+:3], 3'b000};
      if (arrive[m]) begin
        wait_value_q[m*HFH_SEQ_W+:HFH_SEQ_W] <= (entry[E_SEQ+:HFH_SEQ_W] +
            {{(HFH_SEQ_W - HFH_CNT_W) {1'b0}}, msg_admit_index[m*HFH_CNT_W+:HFH_CNT_W]}) & mask;
        wait_channel_q[m*HFH_CH_W+:HFH_CH_W] <= msg_admit_channel[m*HFH_CH_W+:HFH_CH_W];
        wait_record_q[m] <= entry[E_RECORD];
        wait_line_q[m*HFH_LINE_W+:HFH_LINE_W] <= entry[E_LINE+:HFH_LINE_W];
        wait_tag_q[m*HFH_TAG_W+:HFH_TAG_W] <= entry[E_TAG+:HFH_TAG_W];
      end
    end
    if (apply_free && |wait_live) begin
      divert_value <= wait_value_q[pick_index*HFH_SEQ_W+:HFH_SEQ_W];
      divert_channel <= wait_channel_q[pick_index*HFH_CH_W+:HFH_CH_W];
      apply_record_q <= wait_record_q[pick_index];
      apply_line_q <= wait_line_q[pick_index*HFH_LINE_W+:HFH_LINE_W];
      apply_tag_q <= wait_tag_q[pick_index*HFH_TAG_W+:HFH_TAG_W];
    end
  end

endmodule
