// Stage 0 of the arbiter: serial compares and the pick of each header's E after stage 1.

module hfh_arb_forward (
    read0_expect,
    read0_restore,
    hdr_channel,
    h0_seq,
    h0_count,
    h0_top,
    h1_channel,
    h1_end,
    fc_hit,
    f1_bad,
    rec_first,
    rec_channel,
    dec_commit,
    dec_set_record,
    dec_source,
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
    pair_offset
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hfh_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam L = HFH_LINES;
  localparam PAIRS = HFH_LINES - 1;
  localparam CANDS = 6 + PAIRS;  // stored E, restore, four stage 1 ends, earlier headers
  localparam SRC_W = 3;

  input wire [L*HFH_SEQ_W-1:0] read0_expect;
  input wire [L*HFH_SEQ_W-1:0] read0_restore;
  input wire [L*HFH_CH_W-1:0] hdr_channel;
  input wire [L*HFH_SEQ_W-1:0] h0_seq;
  input wire [L*HFH_CNT_W-1:0] h0_count;
  input wire [L*3-1:0] h0_top;
  input wire [L*HFH_CH_W-1:0] h1_channel;
  input wire [L*HFH_SEQ_W-1:0] h1_end;
  input wire [L-1:0] fc_hit;
  input wire [L-1:0] f1_bad;
  input wire [L-1:0] rec_first;
  input wire [L*HFH_CH_W-1:0] rec_channel;
  input wire [L-1:0] dec_commit;
  input wire [L-1:0] dec_set_record;
  input wire [L*SRC_W-1:0] dec_source;
  output reg [L-1:0] fwd_ge_seq;
  output reg [L-1:0] fwd_ge_end;
  output reg [L*HFH_SKIP_W-1:0] fwd_offset;
  output reg [L*HFH_SEQ_W-1:0] fwd_expect;
  output reg [L-1:0] restore_ge_seq;
  output reg [L-1:0] restore_ge_end;
  output reg [L*HFH_SKIP_W-1:0] restore_offset;
  output reg [L*HFH_SEQ_W-1:0] restore_expect;
  output reg [L*PAIRS-1:0] pair_ge_seq;  // [i*3+k] end of header k against header i
  output reg [L*PAIRS-1:0] pair_ge_end;
  output reg [L*PAIRS*HFH_SKIP_W-1:0] pair_offset;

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

  // FORWARDING INTO STAGE 1
  // E and the restore value of each stage 0 header's channel are picked after this
  // cycle's stage 1 writes, so stage 1 never reads a stale E. Decide source codes equal
  // the candidate numbers 0 to 5.
  reg [L*SRC_W-1:0] sel_expect;
  reg [L*SRC_W-1:0] sel_restore;
  reg [  SRC_W-1:0] sel;

  always @* begin : b_forward
    integer i;
    integer k;
    integer l;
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
      sel = 3'd0;
      for (l = 0; l < L; l = l + 1) begin
        if (fc_hit[l] && f1_bad[l] && !rec_first[l] &&
            rec_channel[l*HFH_CH_W+:HFH_CH_W] == hdr_channel[i*HFH_CH_W+:HFH_CH_W]) begin
          sel = 3'd1;
        end
      end
      for (k = 0; k < L; k = k + 1) begin
        if (dec_commit[k] &&
            h1_channel[k*HFH_CH_W+:HFH_CH_W] == hdr_channel[i*HFH_CH_W+:HFH_CH_W]) begin
          sel = 3'd2 + k[SRC_W-1:0];
        end
      end
      sel_expect[i*SRC_W+:SRC_W] = sel;

      sel = 3'd1;
      for (k = 0; k < L; k = k + 1) begin
        if (dec_set_record[k] &&
            h1_channel[k*HFH_CH_W+:HFH_CH_W] == hdr_channel[i*HFH_CH_W+:HFH_CH_W]) begin
          sel = dec_source[k*SRC_W+:SRC_W];
        end
      end
      sel_restore[i*SRC_W+:SRC_W] = sel;

      for (c = 0; c < 6; c = c + 1) begin
        if (sel_expect[i*SRC_W+:SRC_W] == c[SRC_W-1:0]) begin
          fwd_ge_seq[i] = cmp_ge_seq[i*CANDS+c];
          fwd_ge_end[i] = cmp_ge_end[i*CANDS+c];
          fwd_offset[i*HFH_SKIP_W+:HFH_SKIP_W] = cmp_offset[(i*CANDS+c)*HFH_SKIP_W+:HFH_SKIP_W];
        end
        if (sel_restore[i*SRC_W+:SRC_W] == c[SRC_W-1:0]) begin
          restore_ge_seq[i] = cmp_ge_seq[i*CANDS+c];
          restore_ge_end[i] = cmp_ge_end[i*CANDS+c];
          restore_offset[i*HFH_SKIP_W+:HFH_SKIP_W] = cmp_offset[(i*CANDS+c)*HFH_SKIP_W+:HFH_SKIP_W];
        end
      end
      case (sel_expect[i*SRC_W+:SRC_W])
        3'd0: fwd_expect[i*HFH_SEQ_W+:HFH_SEQ_W] = read0_expect[i*HFH_SEQ_W+:HFH_SEQ_W];
        3'd1: fwd_expect[i*HFH_SEQ_W+:HFH_SEQ_W] = read0_restore[i*HFH_SEQ_W+:HFH_SEQ_W];
        3'd2: fwd_expect[i*HFH_SEQ_W+:HFH_SEQ_W] = h1_end[0*HFH_SEQ_W+:HFH_SEQ_W];
        3'd3: fwd_expect[i*HFH_SEQ_W+:HFH_SEQ_W] = h1_end[1*HFH_SEQ_W+:HFH_SEQ_W];
        3'd4: fwd_expect[i*HFH_SEQ_W+:HFH_SEQ_W] = h1_end[2*HFH_SEQ_W+:HFH_SEQ_W];
        default: fwd_expect[i*HFH_SEQ_W+:HFH_SEQ_W] = h1_end[3*HFH_SEQ_W+:HFH_SEQ_W];
      endcase
      case (sel_restore[i*SRC_W+:SRC_W])
        3'd0: restore_expect[i*HFH_SEQ_W+:HFH_SEQ_W] = read0_expect[i*HFH_SEQ_W+:HFH_SEQ_W];
        3'd1: restore_expect[i*HFH_SEQ_W+:HFH_SEQ_W] = read0_restore[i*HFH_SEQ_W+:HFH_SEQ_W];
        3'd2: restore_expect[i*HFH_SEQ_W+:HFH_SEQ_W] = h1_end[0*HFH_SEQ_W+:HFH_SEQ_W];
        3'd3: restore_expect[i*HFH_SEQ_W+:HFH_SEQ_W] = h1_end[1*HFH_SEQ_W+:HFH_SEQ_W];
        3'd4: restore_expect[i*HFH_SEQ_W+:HFH_SEQ_W] = h1_end[2*HFH_SEQ_W+:HFH_SEQ_W];
        default: restore_expect[i*HFH_SEQ_W+:HFH_SEQ_W] = h1_end[3*HFH_SEQ_W+:HFH_SEQ_W];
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
