// Stage 0 of the arbiter: serial compares, and the pick of each header's E at the start of stage 1.

module hfh_arb_forward (
    clk,
    rst_n,
    clear,
    read0_expect,
    read0_restore,
    hdr_channel,
    h0_seq,
    h0_count,
    h0_top,
    h1_channel,
    h1_seq,
    h1_end,
    fc_hit,
    f1_bad,
    rec_first,
    rec_channel,
    dec_commit,
    dec_set_record,
    dec_first,
    dec_source,
    same_channel,
    fwd_ge_seq,
    fwd_ge_end,
    fwd_offset,
    fwd_expect,
    restore_ge_seq,
    restore_ge_end,
    restore_offset,
    restore_expect,
    pair_ge_seq,
    pair_ge_end,
    pair_offset,
    pair_d_ge_end
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hfh_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam L = HFH_LINES;
  localparam PAIRS = HFH_LINES - 1;
  localparam CANDS = 6 + PAIRS;  // stored E, restore, four stage 1 ends, earlier headers
  localparam SRC_W = 3;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire [L*HFH_SEQ_W-1:0] read0_expect;
  input wire [L*HFH_SEQ_W-1:0] read0_restore;
  input wire [L*HFH_CH_W-1:0] hdr_channel;
  input wire [L*HFH_SEQ_W-1:0] h0_seq;
  input wire [L*HFH_CNT_W-1:0] h0_count;
  input wire [L*3-1:0] h0_top;
  input wire [L*HFH_CH_W-1:0] h1_channel;
  input wire [L*HFH_SEQ_W-1:0] h1_seq;
  input wire [L*HFH_SEQ_W-1:0] h1_end;
  input wire [L-1:0] fc_hit;
  input wire [L-1:0] f1_bad;
  input wire [L-1:0] rec_first;
  input wire [L*HFH_CH_W-1:0] rec_channel;
  input wire [L-1:0] dec_commit;
  input wire [L-1:0] dec_set_record;
  input wire [L-1:0] dec_first;  // the record set is that of a first packet, whose d is its s
  input wire [L*SRC_W-1:0] dec_source;
  output wire [L*PAIRS-1:0] same_channel;  // stage 1, [i*3+k] header i and header k, k < i
  output reg [L-1:0] fwd_ge_seq;  // stage 1 from here
  output reg [L-1:0] fwd_ge_end;
  output reg [L*HFH_SKIP_W-1:0] fwd_offset;
  output reg [L*HFH_SEQ_W-1:0] fwd_expect;
  output reg [L-1:0] restore_ge_seq;
  output reg [L-1:0] restore_ge_end;
  output reg [L*HFH_SKIP_W-1:0] restore_offset;
  output reg [L*HFH_SEQ_W-1:0] restore_expect;
  output reg [L*PAIRS-1:0] pair_ge_seq;  // stage 0, [i*3+k] end of header k against header i
  output reg [L*PAIRS-1:0] pair_ge_end;
  output reg [L*PAIRS*HFH_SKIP_W-1:0] pair_offset;
  output wire [L*PAIRS-1:0] pair_d_ge_end;  // stage 1, [i*3+k] s of header k against header i

  // STAGE 0 COMPARES
  // Each header is compared with every value its E can take by the time it is decided:
  // the stored E, the restore value of the channel's pending winner, the ends of the four
  // headers now in stage 1 and the ends of the earlier headers of its own cycle.
  wire [L*CANDS-1:0] cmp_ge_seq;
  wire [L*CANDS-1:0] cmp_ge_end;
  wire [L*CANDS*HFH_SKIP_W-1:0] cmp_offset;

  genvar gi;
  genvar gc;
  generate
    for (gi = 0; gi < L; gi = gi + 1) begin : g_line
      for (gc = 0; gc < CANDS; gc = gc + 1) begin : g_cand
        if (gc < 6 + gi) begin : g_used
          wire [HFH_SEQ_W-1:0] cand_base;
          wire [HFH_CNT_W-1:0] cand_add;
          if (gc == 0) begin : g_stored
            assign cand_base = read0_expect[gi*HFH_SEQ_W+:HFH_SEQ_W];
            assign cand_add  = {HFH_CNT_W{1'b0}};
          end else if (gc == 1) begin : g_restore
            assign cand_base = read0_restore[gi*HFH_SEQ_W+:HFH_SEQ_W];
            assign cand_add  = {HFH_CNT_W{1'b0}};
          end else if (gc < 6) begin : g_stage1
            assign cand_base = h1_end[(gc-2)*HFH_SEQ_W+:HFH_SEQ_W];
            assign cand_add  = {HFH_CNT_W{1'b0}};
          end else begin : g_earlier
            assign cand_base = h0_seq[(gc-6)*HFH_SEQ_W+:HFH_SEQ_W];
            assign cand_add  = h0_count[(gc-6)*HFH_CNT_W+:HFH_CNT_W];
          end
          hfh_arb_cmp u_cmp (
              .cand_base(cand_base),
              .cand_add (cand_add),
              .hdr_seq  (h0_seq[gi*HFH_SEQ_W+:HFH_SEQ_W]),
              .hdr_count(h0_count[gi*HFH_CNT_W+:HFH_CNT_W]),
              .top_byte (h0_top[gi*3+:3]),
              .ge_seq   (cmp_ge_seq[gi*CANDS+gc]),
              .ge_end   (cmp_ge_end[gi*CANDS+gc]),
              .offset   (cmp_offset[(gi*CANDS+gc)*HFH_SKIP_W+:HFH_SKIP_W])
          );
        end else begin : g_unused
          assign cmp_ge_seq[gi*CANDS+gc] = 1'b0;
          assign cmp_ge_end[gi*CANDS+gc] = 1'b0;
          assign cmp_offset[(gi*CANDS+gc)*HFH_SKIP_W+:HFH_SKIP_W] = {HFH_SKIP_W{1'b0}};
        end
      end
    end
  endgenerate

  // FIRST PACKET STARTS
  // A first packet's d is its own s, which no stored value holds until its record is
  // written. Each header is therefore also compared with the s of the four stage 1 headers
  // and of the earlier headers of its own cycle. Only the end compare is used.
  localparam STARTS = L + PAIRS;  // four stage 1 starts, earlier headers

  wire [L*STARTS-1:0] start_ge_end;

  genvar gs;
  generate
    for (gi = 0; gi < L; gi = gi + 1) begin : g_start_line
      for (gs = 0; gs < STARTS; gs = gs + 1) begin : g_start
        if (gs < L + gi) begin : g_used
          wire [HFH_SEQ_W-1:0] start_base;
          // Only the sign of s - (s' + c') is read.
          /* verilator lint_off UNUSEDSIGNAL */
          wire start_ge_seq;
          wire [HFH_SKIP_W-1:0] start_offset;
          /* verilator lint_on UNUSEDSIGNAL */
          if (gs < L) begin : g_stage1
            assign start_base = h1_seq[gs*HFH_SEQ_W+:HFH_SEQ_W];
          end else begin : g_earlier
            assign start_base = h0_seq[(gs-L)*HFH_SEQ_W+:HFH_SEQ_W];
          end
          hfh_arb_cmp u_cmp (
              .cand_base(start_base),
              .cand_add ({HFH_CNT_W{1'b0}}),
              .hdr_seq  (h0_seq[gi*HFH_SEQ_W+:HFH_SEQ_W]),
              .hdr_count(h0_count[gi*HFH_CNT_W+:HFH_CNT_W]),
              .top_byte (h0_top[gi*3+:3]),
              .ge_seq   (start_ge_seq),
              .ge_end   (start_ge_end[gi*STARTS+gs]),
              .offset   (start_offset)
          );
        end else begin : g_unused
          assign start_ge_end[gi*STARTS+gs] = 1'b0;
        end
      end
    end
  endgenerate

  // STAGE 1 CANDIDATES
  // Every candidate's compare results are registered, and the candidate is picked at the
  // start of stage 1 from the registered decisions of the headers that were in stage 1
  // one cycle before. The late stage 1 decisions then only reach flops, never the compare
  // select.
  localparam NEAR = 6;  // stored E, restore, four stage 1 ends

  reg [L*NEAR-1:0] cand_ge_seq_q;
  reg [L*NEAR-1:0] cand_ge_end_q;
  reg [L*NEAR*HFH_SKIP_W-1:0] cand_offset_q;
  reg [L*HFH_SEQ_W-1:0] expect_q;
  reg [L*HFH_SEQ_W-1:0] restore_q;
  reg [L*HFH_SEQ_W-1:0] end_q;
  reg [L-1:0] bad_q;  // a bad check of this cycle restores the header's channel
  reg [L*L-1:0] match_q;  // [i*4+k] header i and stage 1 header k share a channel
  reg [L*PAIRS-1:0] same_q;
  reg [L-1:0] commit_q;
  reg [L-1:0] set_record_q;
  reg [L*SRC_W-1:0] source_q;
  reg [L-1:0] first_q;
  reg [L*L-1:0] start_ge_end_q;  // [i*4+k] s of stage 1 header k at or after the end of header i
  reg [L*PAIRS-1:0] pair_start_q;

  reg [L-1:0] bad_d;
  reg [L*L-1:0] match_d;
  reg [L*PAIRS-1:0] same_d;

  always @* begin : b_match
    integer i;
    integer k;
    integer l;

    same_d = {(L * PAIRS) {1'b0}};
    for (i = 0; i < L; i = i + 1) begin
      bad_d[i] = 1'b0;
      for (l = 0; l < L; l = l + 1) begin
        if (fc_hit[l] && f1_bad[l] && !rec_first[l] &&
            rec_channel[l*HFH_CH_W+:HFH_CH_W] == hdr_channel[i*HFH_CH_W+:HFH_CH_W]) begin
          bad_d[i] = 1'b1;
        end
      end
      for (k = 0; k < L; k = k + 1) begin
        match_d[i*L+k] = h1_channel[k*HFH_CH_W+:HFH_CH_W] == hdr_channel[i*HFH_CH_W+:HFH_CH_W];
      end
      for (k = 0; k < i; k = k + 1) begin
        same_d[i*PAIRS+k] = hdr_channel[k*HFH_CH_W+:HFH_CH_W] == hdr_channel[i*HFH_CH_W+:HFH_CH_W];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin : b_select_regs
    if (!rst_n) begin
      commit_q <= {L{1'b0}};
      set_record_q <= {L{1'b0}};
      first_q <= {L{1'b0}};
      bad_q <= {L{1'b0}};
    end else if (clear) begin
      commit_q <= {L{1'b0}};
      set_record_q <= {L{1'b0}};
      first_q <= {L{1'b0}};
      bad_q <= {L{1'b0}};
    end else begin
      commit_q <= dec_commit;
      set_record_q <= dec_set_record;
      first_q <= dec_first;
      bad_q <= bad_d;
    end
  end

  always @(posedge clk or negedge rst_n) begin : b_cand_regs
    integer i;
    integer c;

    if (!rst_n) begin
      cand_ge_seq_q <= {(L * NEAR) {1'b0}};
      cand_ge_end_q <= {(L * NEAR) {1'b0}};
      cand_offset_q <= {(L * NEAR * HFH_SKIP_W) {1'b0}};
      expect_q <= {(L * HFH_SEQ_W) {1'b0}};
      restore_q <= {(L * HFH_SEQ_W) {1'b0}};
      end_q <= {(L * HFH_SEQ_W) {1'b0}};
      match_q <= {(L * L) {1'b0}};
      same_q <= {(L * PAIRS) {1'b0}};
      source_q <= {(L * SRC_W) {1'b0}};
      start_ge_end_q <= {(L * L) {1'b0}};
      pair_start_q <= {(L * PAIRS) {1'b0}};
    end else begin
      for (i = 0; i < L; i = i + 1) begin
        for (c = 0; c < NEAR; c = c + 1) begin
          cand_ge_seq_q[i*NEAR+c] <= cmp_ge_seq[i*CANDS+c];
          cand_ge_end_q[i*NEAR+c] <= cmp_ge_end[i*CANDS+c];
          cand_offset_q[(i*NEAR+c)*HFH_SKIP_W+:HFH_SKIP_W] <=
              cmp_offset[(i*CANDS+c)*HFH_SKIP_W+:HFH_SKIP_W];
        end
      end
      expect_q <= read0_expect;
      restore_q <= read0_restore;
      end_q <= h1_end;
      match_q <= match_d;
      same_q <= same_d;
      source_q <= dec_source;
      for (i = 0; i < L; i = i + 1) begin
        start_ge_end_q[i*L+:L] <= start_ge_end[i*STARTS+:L];
        pair_start_q[i*PAIRS+:PAIRS] <= start_ge_end[i*STARTS+L+:PAIRS];
      end
    end
  end

  assign same_channel  = same_q;
  assign pair_d_ge_end = pair_start_q;

  // FORWARDING INTO STAGE 1
  // E and the restore value of each header's channel as they stand after the writes of the
  // cycle before. Decide source codes equal the candidate numbers 0 to 5.
  reg [L*SRC_W-1:0] sel_expect;
  reg [L*SRC_W-1:0] sel_restore;
  reg [  SRC_W-1:0] sel;
  reg               from_start;
  reg               start_ge;

  always @* begin : b_forward
    integer i;
    integer k;
    integer c;

    sel_expect = {(L * SRC_W) {1'b0}};
    sel_restore = {(L * SRC_W) {1'b0}};
    sel = {SRC_W{1'b0}};
    fwd_ge_seq = {L{1'b0}};
    fwd_ge_end = {L{1'b0}};
    fwd_offset = {(L * HFH_SKIP_W) {1'b0}};
    fwd_expect = {(L * HFH_SEQ_W) {1'b0}};
    restore_ge_seq = {L{1'b0}};
    restore_ge_end = {L{1'b0}};
    restore_offset = {(L * HFH_SKIP_W) {1'b0}};
    restore_expect = {(L * HFH_SEQ_W) {1'b0}};
    for (i = 0; i < L; i = i + 1) begin
      sel = bad_q[i] ? 3'd1 : 3'd0;
      for (k = 0; k < L; k = k + 1) begin
        if (commit_q[k] && match_q[i*L+k]) begin
          sel = 3'd2 + k[SRC_W-1:0];
        end
      end
      sel_expect[i*SRC_W+:SRC_W] = sel;

      sel = 3'd1;
      from_start = 1'b0;
      start_ge = 1'b0;
      for (k = 0; k < L; k = k + 1) begin
        if (set_record_q[k] && match_q[i*L+k]) begin
          sel = source_q[k*SRC_W+:SRC_W];
          from_start = first_q[k];
          start_ge = start_ge_end_q[i*L+k];
        end
      end
      sel_restore[i*SRC_W+:SRC_W] = sel;

      for (c = 0; c < NEAR; c = c + 1) begin
        if (sel_expect[i*SRC_W+:SRC_W] == c[SRC_W-1:0]) begin
          fwd_ge_seq[i] = cand_ge_seq_q[i*NEAR+c];
          fwd_ge_end[i] = cand_ge_end_q[i*NEAR+c];
          fwd_offset[i*HFH_SKIP_W+:HFH_SKIP_W] = cand_offset_q[(i*NEAR+c)*HFH_SKIP_W+:HFH_SKIP_W];
        end
        if (sel_restore[i*SRC_W+:SRC_W] == c[SRC_W-1:0]) begin
          restore_ge_seq[i] = cand_ge_seq_q[i*NEAR+c];
          restore_ge_end[i] = cand_ge_end_q[i*NEAR+c];
          restore_offset[i*HFH_SKIP_W+:HFH_SKIP_W] = cand_offset_q[(i*NEAR+c)*HFH_SKIP_W+:HFH_SKIP_W];
        end
      end
      // The restore value of a first packet is never loaded into E, because its bad check
      // clears the channel or starts a promotion, so only its end compare is replaced.
      if (from_start) begin
        restore_ge_end[i] = start_ge;
      end
      case (sel_expect[i*SRC_W+:SRC_W])
        3'd0: fwd_expect[i*HFH_SEQ_W+:HFH_SEQ_W] = expect_q[i*HFH_SEQ_W+:HFH_SEQ_W];
        3'd1: fwd_expect[i*HFH_SEQ_W+:HFH_SEQ_W] = restore_q[i*HFH_SEQ_W+:HFH_SEQ_W];
        3'd2: fwd_expect[i*HFH_SEQ_W+:HFH_SEQ_W] = end_q[0*HFH_SEQ_W+:HFH_SEQ_W];
        3'd3: fwd_expect[i*HFH_SEQ_W+:HFH_SEQ_W] = end_q[1*HFH_SEQ_W+:HFH_SEQ_W];
        3'd4: fwd_expect[i*HFH_SEQ_W+:HFH_SEQ_W] = end_q[2*HFH_SEQ_W+:HFH_SEQ_W];
        default: fwd_expect[i*HFH_SEQ_W+:HFH_SEQ_W] = end_q[3*HFH_SEQ_W+:HFH_SEQ_W];
      endcase
      case (sel_restore[i*SRC_W+:SRC_W])
        3'd0: restore_expect[i*HFH_SEQ_W+:HFH_SEQ_W] = expect_q[i*HFH_SEQ_W+:HFH_SEQ_W];
        3'd1: restore_expect[i*HFH_SEQ_W+:HFH_SEQ_W] = restore_q[i*HFH_SEQ_W+:HFH_SEQ_W];
        3'd2: restore_expect[i*HFH_SEQ_W+:HFH_SEQ_W] = end_q[0*HFH_SEQ_W+:HFH_SEQ_W];
        3'd3: restore_expect[i*HFH_SEQ_W+:HFH_SEQ_W] = end_q[1*HFH_SEQ_W+:HFH_SEQ_W];
        3'd4: restore_expect[i*HFH_SEQ_W+:HFH_SEQ_W] = end_q[2*HFH_SEQ_W+:HFH_SEQ_W];
        default: restore_expect[i*HFH_SEQ_W+:HFH_SEQ_W] = end_q[3*HFH_SEQ_W+:HFH_SEQ_W];
      endcase
    end
  end

  // PAIRS OF THIS CYCLE

  always @* begin : b_pairs
    integer i;
    integer k;

    pair_ge_seq = {(L * PAIRS) {1'b0}};
    pair_ge_end = {(L * PAIRS) {1'b0}};
    pair_offset = {(L * PAIRS * HFH_SKIP_W) {1'b0}};
    for (i = 0; i < L; i = i + 1) begin
      for (k = 0; k < PAIRS; k = k + 1) begin
        pair_ge_seq[i*PAIRS+k] = cmp_ge_seq[i*CANDS+6+k];
        pair_ge_end[i*PAIRS+k] = cmp_ge_end[i*CANDS+6+k];
        pair_offset[(i*PAIRS+k)*HFH_SKIP_W+:HFH_SKIP_W] =
            cmp_offset[(i*CANDS+6+k)*HFH_SKIP_W+:HFH_SKIP_W];
      end
    end
  end

endmodule
