// Hold lane releases: store reads, lane decisions and check results in packet order.

module hfh_hold_release (
    clk,
    rst_n,
    clear,
    push_valid,
    push_ready,
    push_handle,
    push_channel,
    push_good,
    push_bad,
    push_first,
    push_seq,
    push_skip,
    push_count,
    push_end,
    push_plen,
    push_poff,
    push_moff,
    push_lenfmt,
    push_seqw,
    push_time,
    push_flags,
    st_rel_valid,
    st_rel_ready,
    st_rel_handle,
    st_rel_first,
    beat_last_fire,
    hold_dec_valid,
    hold_dec_action,
    hold_dec_channel,
    hold_dec_seq,
    hold_dec_skip,
    hold_dec_count,
    hold_dec_plen,
    hold_dec_poff,
    hold_dec_moff,
    hold_dec_lenfmt,
    hold_dec_seqw,
    hold_dec_time,
    hold_dec_flags,
    res_valid,
    res_bad,
    res_handle,
    hold_chk_valid,
    hold_chk_bad,
    hold_chk_channel,
    hold_chk_first,
    hold_chk_end,
    hold_chk_time,
    admit_valid,
    admit_divert,
    admit_index,
    done_valid,
    done_ready,
    done_divert,
    done_bad,
    done_handle,
    done_channel,
    done_first,
    done_end,
    done_index,
    done_count,
    done_plen,
    done_poff,
    done_moff,
    done_lenfmt,
    done_seqw,
    done_time,
    done_flags,
    pend_valid,
    pend_channel
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hfh_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam H_W = HFH_HANDLE_W;
  localparam DEPTH = 8;
  localparam PTR_W = 3;

  input wire clk;
  input wire rst_n;
  input wire clear;

  // GRANTED RELEASES
  input wire push_valid;
  output wire push_ready;
  input wire [H_W-1:0] push_handle;
  input wire [HFH_CH_W-1:0] push_channel;
  input wire push_good;  // check passed before the grant
  input wire push_bad;  // check failed by the grant
  input wire [HFH_SEQ_W-1:0] push_first;  // s of the packet
  input wire [HFH_SEQ_W-1:0] push_seq;  // first delivered sequence, d of a pending winner
  input wire [HFH_SKIP_W-1:0] push_skip;
  input wire [HFH_CNT_W-1:0] push_count;
  input wire [HFH_SEQ_W-1:0] push_end;
  input wire [HFH_PLEN_W-1:0] push_plen;
  input wire [HFH_POFF_W-1:0] push_poff;
  input wire [HFH_MOFF_W-1:0] push_moff;
  input wire [3:0] push_lenfmt;
  input wire [3:0] push_seqw;
  input wire [HFH_TS_W-1:0] push_time;
  input wire [2:0] push_flags;

  // STORE READER
  output wire st_rel_valid;
  input wire st_rel_ready;
  output wire [H_W-1:0] st_rel_handle;
  input wire st_rel_first;
  input wire beat_last_fire;  // last beat of a release taken by the hold lane

  // HOLD LANE
  output reg hold_dec_valid;
  output reg [HFH_ACT_W-1:0] hold_dec_action;
  output reg [HFH_CH_W-1:0] hold_dec_channel;
  output reg [HFH_SEQ_W-1:0] hold_dec_seq;
  output reg [HFH_SKIP_W-1:0] hold_dec_skip;
  output reg [HFH_CNT_W-1:0] hold_dec_count;
  output reg [HFH_PLEN_W-1:0] hold_dec_plen;
  output reg [HFH_POFF_W-1:0] hold_dec_poff;
  output reg [HFH_MOFF_W-1:0] hold_dec_moff;
  output reg [3:0] hold_dec_lenfmt;
  output reg [3:0] hold_dec_seqw;
  output reg [HFH_TS_W-1:0] hold_dec_time;
  output reg [2:0] hold_dec_flags;
  input wire [HFH_SOURCES-1:0] res_valid;  // checks of the sources, by handle
  input wire [HFH_SOURCES-1:0] res_bad;
  input wire [HFH_SOURCES*H_W-1:0] res_handle;
  output reg hold_chk_valid;
  output reg hold_chk_bad;
  output reg [HFH_CH_W-1:0] hold_chk_channel;
  output reg [HFH_SEQ_W-1:0] hold_chk_first;
  output reg [HFH_SEQ_W-1:0] hold_chk_end;
  output reg [HFH_TS_W-1:0] hold_chk_time;
  input wire admit_valid;
  input wire admit_divert;
  input wire [HFH_CNT_W-1:0] admit_index;

  // FINISHED RELEASES
  output wire done_valid;
  input wire done_ready;
  output wire done_divert;
  output wire done_bad;
  output wire [H_W-1:0] done_handle;
  output wire [HFH_CH_W-1:0] done_channel;
  output wire [HFH_SEQ_W-1:0] done_first;
  output wire [HFH_SEQ_W-1:0] done_end;
  output wire [HFH_CNT_W-1:0] done_index;
  output wire [HFH_CNT_W-1:0] done_count;
  output wire [HFH_PLEN_W-1:0] done_plen;
  output wire [HFH_POFF_W-1:0] done_poff;
  output wire [HFH_MOFF_W-1:0] done_moff;
  output wire [3:0] done_lenfmt;
  output wire [3:0] done_seqw;
  output wire [HFH_TS_W-1:0] done_time;
  output wire [2:0] done_flags;

  // RELEASES NOT YET DECIDED ON THE LANE
  output reg [DEPTH-1:0] pend_valid;
  output reg [DEPTH*HFH_CH_W-1:0] pend_channel;

  // RECORDS
  reg [H_W-1:0] rec_handle[0:DEPTH-1];
  reg [HFH_CH_W-1:0] rec_channel[0:DEPTH-1];
  reg [HFH_SEQ_W-1:0] rec_first[0:DEPTH-1];
  reg [HFH_SEQ_W-1:0] rec_seq[0:DEPTH-1];
  reg [HFH_SKIP_W-1:0] rec_skip[0:DEPTH-1];
  reg [HFH_CNT_W-1:0] rec_count[0:DEPTH-1];
  reg [HFH_SEQ_W-1:0] rec_end[0:DEPTH-1];
  reg [HFH_PLEN_W-1:0] rec_plen[0:DEPTH-1];
  reg [HFH_POFF_W-1:0] rec_poff[0:DEPTH-1];
  reg [HFH_MOFF_W-1:0] rec_moff[0:DEPTH-1];
  reg [3:0] rec_lenfmt[0:DEPTH-1];
  reg [3:0] rec_seqw[0:DEPTH-1];
  reg [HFH_TS_W-1:0] rec_time[0:DEPTH-1];
  reg [2:0] rec_flags[0:DEPTH-1];
  reg [HFH_CNT_W-1:0] rec_index[0:DEPTH-1];
  reg [DEPTH-1:0] res_q;  // check known, at the grant or later
  reg [DEPTH-1:0] bad_q;
  reg [DEPTH-1:0] chk_q;  // check result sent to the lane
  reg [DEPTH-1:0] divert_q;
  reg [DEPTH-1:0] res_hit;

  // Pointers in packet order: written, read started, first beat seen, decided, admitted,
  // last beat taken, retired. A record retires only after its last beat, because the store
  // must not see its handle bound again while the reader still follows it.
  reg [PTR_W:0] wr_q;
  reg [PTR_W:0] rel_q;
  reg [PTR_W:0] firsts_q;
  reg [PTR_W:0] dec_q;
  reg [PTR_W:0] adm_q;
  reg [PTR_W:0] lasts_q;
  reg [PTR_W:0] rd_q;

  wire [PTR_W-1:0] wr_ptr = wr_q[PTR_W-1:0];
  wire [PTR_W-1:0] rel_ptr = rel_q[PTR_W-1:0];
  wire [PTR_W-1:0] dec_ptr = dec_q[PTR_W-1:0];
  wire [PTR_W-1:0] adm_ptr = adm_q[PTR_W-1:0];
  wire [PTR_W-1:0] rd_ptr = rd_q[PTR_W-1:0];
  wire [PTR_W-1:0] dec_prev = dec_ptr - 1'b1;

  wire full = (wr_q - rd_q) == DEPTH[PTR_W:0];
  wire push_fire = push_valid & ~full;
  wire rel_fire = st_rel_valid & st_rel_ready;

  // A decision goes out once its first beat is accepted and the packet before it has its
  // check result, because the lane pairs a check result with its latest decision. Every
  // release gets one, a good one in the cycle after its decision when its check passed
  // before the grant.
  wire prev_done = (dec_q == rd_q) || chk_q[dec_prev];
  wire dec_ready = (firsts_q != dec_q) && prev_done;
  wire chk_send = (dec_q != rd_q) && !chk_q[dec_prev] && res_q[dec_prev];
  wire retire = done_valid && done_ready;

  assign push_ready = ~full;
  assign st_rel_valid = rel_q != wr_q;
  assign st_rel_handle = rec_handle[rel_ptr];

  // Checks that arrive after the grant are matched by handle among the live records.
  reg [DEPTH-1:0] res_hit_bad;
  reg push_hit;  // the check of the packet being pushed arrives in the same cycle
  reg push_hit_bad;

  always @* begin : b_res_hit
    integer e;
    integer g;

    push_hit = 1'b0;
    push_hit_bad = 1'b0;
    for (g = 0; g < HFH_SOURCES; g = g + 1) begin
      if (res_valid[g] && res_handle[g*H_W+:H_W] == push_handle) begin
        push_hit = 1'b1;
        push_hit_bad = res_bad[g];
      end
    end
    for (e = 0; e < DEPTH; e = e + 1) begin
      res_hit[e] = 1'b0;
      res_hit_bad[e] = 1'b0;
      for (g = 0; g < HFH_SOURCES; g = g + 1) begin
        if (res_valid[g] && !res_q[e] && rec_handle[e] == res_handle[g*H_W+:H_W]) begin
          res_hit[e] = 1'b1;
          res_hit_bad[e] = res_bad[g];
        end
      end
    end
  end

  // RECORD FIELDS
  always @(posedge clk) begin
    if (push_fire) begin
      rec_handle[wr_ptr] <= push_handle;
      rec_channel[wr_ptr] <= push_channel;
      rec_first[wr_ptr] <= push_first;
      rec_seq[wr_ptr] <= push_seq;
      rec_skip[wr_ptr] <= push_skip;
      rec_count[wr_ptr] <= push_count;
      rec_end[wr_ptr] <= push_end;
      rec_plen[wr_ptr] <= push_plen;
      rec_poff[wr_ptr] <= push_poff;
      rec_moff[wr_ptr] <= push_moff;
      rec_lenfmt[wr_ptr] <= push_lenfmt;
      rec_seqw[wr_ptr] <= push_seqw;
      rec_time[wr_ptr] <= push_time;
      rec_flags[wr_ptr] <= push_flags;
    end
    if (admit_valid) begin
      rec_index[adm_ptr] <= admit_index;
    end
  end

  // CONTROL
  reg [DEPTH-1:0] res_d;
  reg [DEPTH-1:0] bad_d;
  reg [DEPTH-1:0] chk_d;
  reg [DEPTH-1:0] divert_d;
  reg [  PTR_W:0] adm_d;
  reg [  PTR_W:0] lasts_d;
  reg [  PTR_W:0] rd_d;

  always @* begin
    res_d = res_q | res_hit;
    bad_d = bad_q | res_hit_bad;
    chk_d = chk_q;
    divert_d = divert_q;
    if (push_fire) begin
      res_d[wr_ptr] = push_good | push_bad | push_hit;
      bad_d[wr_ptr] = push_bad || (!push_good && push_hit && push_hit_bad);
      chk_d[wr_ptr] = 1'b0;
      divert_d[wr_ptr] = 1'b0;
    end
    if (chk_send) begin
      chk_d[dec_prev] = 1'b1;
    end
    if (admit_valid) begin
      divert_d[adm_ptr] = admit_divert;
    end
    adm_d = adm_q + {{PTR_W{1'b0}}, admit_valid};
    lasts_d = lasts_q + {{PTR_W{1'b0}}, beat_last_fire};
    rd_d = rd_q + {{PTR_W{1'b0}}, retire};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_q <= {DEPTH{1'b1}};
      bad_q <= {DEPTH{1'b0}};
      chk_q <= {DEPTH{1'b0}};
      divert_q <= {DEPTH{1'b0}};
      wr_q <= {(PTR_W + 1) {1'b0}};
      rel_q <= {(PTR_W + 1) {1'b0}};
      firsts_q <= {(PTR_W + 1) {1'b0}};
      dec_q <= {(PTR_W + 1) {1'b0}};
      adm_q <= {(PTR_W + 1) {1'b0}};
      lasts_q <= {(PTR_W + 1) {1'b0}};
      rd_q <= {(PTR_W + 1) {1'b0}};
    end else if (clear) begin
      res_q <= {DEPTH{1'b1}};
      bad_q <= {DEPTH{1'b0}};
      chk_q <= {DEPTH{1'b0}};
      divert_q <= {DEPTH{1'b0}};
      wr_q <= {(PTR_W + 1) {1'b0}};
      rel_q <= {(PTR_W + 1) {1'b0}};
      firsts_q <= {(PTR_W + 1) {1'b0}};
      dec_q <= {(PTR_W + 1) {1'b0}};
      adm_q <= {(PTR_W + 1) {1'b0}};
      lasts_q <= {(PTR_W + 1) {1'b0}};
      rd_q <= {(PTR_W + 1) {1'b0}};
    end else begin
      res_q <= res_d;
      bad_q <= bad_d;
      chk_q <= chk_d;
      divert_q <= divert_d;
      adm_q <= adm_d;
      lasts_q <= lasts_d;
      rd_q <= rd_d;
      if (push_fire) begin
        wr_q <= wr_q + 1'b1;
      end
      if (rel_fire) begin
        rel_q <= rel_q + 1'b1;
      end
      if (st_rel_first) begin
        firsts_q <= firsts_q + 1'b1;
      end
      if (dec_ready) begin
        dec_q <= dec_q + 1'b1;
      end
    end
  end

  // LANE DECISION
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_dec_valid <= 1'b0;
      hold_chk_valid <= 1'b0;
    end else if (clear) begin
      hold_dec_valid <= 1'b0;
      hold_chk_valid <= 1'b0;
    end else begin
      hold_dec_valid <= dec_ready;
      hold_chk_valid <= chk_send;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_dec_action <= HFH_ACT_DISCARD;
      hold_dec_channel <= {HFH_CH_W{1'b0}};
      hold_dec_seq <= {HFH_SEQ_W{1'b0}};
      hold_dec_skip <= {HFH_SKIP_W{1'b0}};
      hold_dec_count <= {HFH_CNT_W{1'b0}};
      hold_dec_plen <= {HFH_PLEN_W{1'b0}};
      hold_dec_poff <= {HFH_POFF_W{1'b0}};
      hold_dec_moff <= {HFH_MOFF_W{1'b0}};
      hold_dec_lenfmt <= 4'd0;
      hold_dec_seqw <= 4'd0;
      hold_dec_time <= {HFH_TS_W{1'b0}};
      hold_dec_flags <= 3'd0;
      hold_chk_bad <= 1'b0;
      hold_chk_channel <= {HFH_CH_W{1'b0}};
      hold_chk_first <= {HFH_SEQ_W{1'b0}};
      hold_chk_end <= {HFH_SEQ_W{1'b0}};
      hold_chk_time <= {HFH_TS_W{1'b0}};
    end else begin
      hold_dec_action <= HFH_ACT_DIRECT;
      hold_dec_channel <= rec_channel[dec_ptr];
      hold_dec_seq <= rec_seq[dec_ptr];
      hold_dec_skip <= rec_skip[dec_ptr];
      hold_dec_count <= rec_count[dec_ptr];
      hold_dec_plen <= rec_plen[dec_ptr];
      hold_dec_poff <= rec_poff[dec_ptr];
      hold_dec_moff <= rec_moff[dec_ptr];
      hold_dec_lenfmt <= rec_lenfmt[dec_ptr];
      hold_dec_seqw <= rec_seqw[dec_ptr];
      hold_dec_time <= rec_time[dec_ptr];
      hold_dec_flags <= rec_flags[dec_ptr];
      hold_chk_bad <= bad_q[dec_prev];
      hold_chk_channel <= rec_channel[dec_prev];
      hold_chk_first <= rec_seq[dec_prev];
      hold_chk_end <= rec_end[dec_prev];
      hold_chk_time <= rec_time[dec_prev];
    end
  end

  // UNDECIDED RECORDS
  always @* begin : b_pend
    integer e;
    reg [PTR_W:0] waiting;
    reg [PTR_W-1:0] distance;

    waiting = wr_q - dec_q;
    for (e = 0; e < DEPTH; e = e + 1) begin
      distance = e[PTR_W-1:0] - dec_ptr;
      pend_valid[e] = {1'b0, distance} < waiting;
      pend_channel[e*HFH_CH_W+:HFH_CH_W] = rec_channel[e];
    end
  end

  // HEAD RECORD
  // The finished release is a copy of the record at rd_q in flops, so that placement starts
  // from a flop and not from the read pointer's fanout and record multiplexer. The copy is
  // loaded with the record that rd_q will point at, as this cycle's writes leave it.
  localparam REC_W = H_W + HFH_CH_W + 2 * HFH_SEQ_W + HFH_CNT_W + HFH_PLEN_W + HFH_POFF_W +
      HFH_MOFF_W + 8 + HFH_TS_W + 3;

  wire [PTR_W-1:0] rd_stay = clear ? {PTR_W{1'b0}} : rd_ptr;
  wire [PTR_W-1:0] rd_step = rd_ptr + 1'b1;
  wire head_step = retire && !clear;
  wire [REC_W-1:0] push_record = {
    push_handle,
    push_channel,
    push_first,
    push_end,
    push_count,
    push_plen,
    push_poff,
    push_moff,
    push_lenfmt,
    push_seqw,
    push_time,
    push_flags
  };
  reg [REC_W-1:0] stay_record;
  reg [REC_W-1:0] step_record;
  reg [HFH_CNT_W-1:0] stay_index;
  reg [HFH_CNT_W-1:0] step_index;
  reg [REC_W-1:0] head_record_q;
  reg [HFH_CNT_W-1:0] head_index_q;
  reg head_valid_q;
  reg head_divert_q;
  reg head_bad_q;

  always @* begin
    stay_record = {
      rec_handle[rd_stay],
      rec_channel[rd_stay],
      rec_first[rd_stay],
      rec_end[rd_stay],
      rec_count[rd_stay],
      rec_plen[rd_stay],
      rec_poff[rd_stay],
      rec_moff[rd_stay],
      rec_lenfmt[rd_stay],
      rec_seqw[rd_stay],
      rec_time[rd_stay],
      rec_flags[rd_stay]
    };
    step_record = {
      rec_handle[rd_step],
      rec_channel[rd_step],
      rec_first[rd_step],
      rec_end[rd_step],
      rec_count[rd_step],
      rec_plen[rd_step],
      rec_poff[rd_step],
      rec_moff[rd_step],
      rec_lenfmt[rd_step],
      rec_seqw[rd_step],
      rec_time[rd_step],
      rec_flags[rd_step]
    };
    stay_index = rec_index[rd_stay];
    step_index = rec_index[rd_step];
    if (push_fire && wr_ptr == rd_stay) begin
      stay_record = push_record;
    end
    if (push_fire && wr_ptr == rd_step) begin
      step_record = push_record;
    end
    if (admit_valid && adm_ptr == rd_stay) begin
      stay_index = admit_index;
    end
    if (admit_valid && adm_ptr == rd_step) begin
      step_index = admit_index;
    end
  end

  always @(posedge clk) begin
    head_record_q <= head_step ? step_record : stay_record;
    head_index_q  <= head_step ? step_index : stay_index;
  end

  // The next pointers and flags are those the control registers take in this cycle.
  wire [PTR_W-1:0] rd_d_ptr = rd_d[PTR_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q  <= 1'b0;
      head_divert_q <= 1'b0;
      head_bad_q    <= 1'b0;
    end else if (clear) begin
      head_valid_q  <= 1'b0;
      head_divert_q <= 1'b0;
      head_bad_q    <= 1'b0;
    end else begin
      head_valid_q  <= (rd_d != adm_d) && (rd_d != lasts_d) && chk_d[rd_d_ptr];
      head_divert_q <= divert_d[rd_d_ptr];
      head_bad_q    <= bad_d[rd_d_ptr];
    end
  end

  // FINISHED RELEASES
  assign done_valid = head_valid_q;
  assign done_divert = head_divert_q;
  assign done_bad = head_bad_q;
  assign {
    done_handle,
    done_channel,
    done_first,
    done_end,
    done_count,
    done_plen,
    done_poff,
    done_moff,
    done_lenfmt,
    done_seqw,
    done_time,
    done_flags
  } = head_record_q;
  assign done_index = head_index_q;

endmodule
