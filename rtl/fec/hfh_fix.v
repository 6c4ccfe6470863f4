// Correction datapath: rebuilds erased packets of a block, checks them and releases them.

module hfh_fix (
    clk,
    rst_n,
    clear,
    quiesce,
    csr_chan_prof,
    csr_prof,
    csr_time,
    arb_chan_clear_valid,
    arb_chan_clear_channel,
    syn_job_valid,
    syn_job_slot,
    syn_job_data,
    syn_fix_skip,
    fix_slot_done_valid,
    fix_slot_done_slot,
    fix_syn_rd_valid,
    fix_syn_rd_slot,
    fix_syn_rd_word,
    syn_fix_rd_data,
    era_fix_wgt_valid,
    era_fix_wgt_slot,
    era_fix_wgt_pos,
    era_fix_wgt_data,
    era_fix_done_valid,
    era_fix_done_slot,
    kes_fix_fail_valid,
    kes_fix_fail_slot,
    kes_fix_fail_column,
    kes_fix_done_valid,
    kes_fix_done_slot,
    fix_kes_abandon_valid,
    fix_kes_abandon_slot,
    syn_fail_valid,
    syn_fail_channel,
    sus_rd_valid,
    sus_rd_ready,
    sus_rd_row,
    sus_rd_word,
    sus_rsp_valid,
    sus_rsp_data,
    fix_hdr_valid,
    fix_hdr_ready,
    fix_hdr_kind,
    fix_hdr_channel,
    fix_hdr_session,
    fix_hdr_seq,
    fix_hdr_count,
    fix_hdr_plen,
    fix_hdr_time,
    fix_beat_valid,
    fix_beat_ready,
    fix_beat_data,
    fix_beat_keep,
    fix_beat_first,
    fix_beat_last,
    fec_fail_valid,
    fec_fail_channel,
    fix_event,
    fix_idle,
    fix_out_valid,
    fix_out_slot,
    fix_out_pos,
    fix_out_word,
    fix_out_data
);

  `include "hfh_defs.vh"
  `include "hfh_fec_defs.vh"

  localparam SLOTS = HFH_SLOTS;
  localparam POSITIONS = HFH_FEC_POSITIONS;
  localparam WORD_W = HFH_SYN_WORD_IDX_W;
  localparam TERMS = HFH_SYN_PER_COL;
  localparam BUF_W = 32 + HFH_DATA_W;
  localparam BUF_ADDR_W = HFH_SLOT_W + 1 + WORD_W;
  localparam BUF_DEPTH = 1 << BUF_ADDR_W;
  localparam REC_W = HFH_FEC_REC_W;
  localparam REC_DEPTH = 2 * SLOTS;  // one per rebuild buffer
  localparam EV_W = HFH_FX_EV_N * HFH_EV_CNT_W;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire quiesce;

  input wire [HFH_CHANNELS*HFH_PROF_IDX_W-1:0] csr_chan_prof;
  input wire [HFH_PROFILES*HFH_PROF_W-1:0] csr_prof;
  input wire [HFH_TS_W-1:0] csr_time;
  input wire arb_chan_clear_valid;
  input wire [HFH_CH_W-1:0] arb_chan_clear_channel;

  input wire syn_job_valid;
  input wire [HFH_SLOT_W-1:0] syn_job_slot;
  input wire [HFH_FEC_JOB_W-1:0] syn_job_data;
  input wire [SLOTS*POSITIONS-1:0] syn_fix_skip;
  output wire fix_slot_done_valid;
  output wire [HFH_SLOT_W-1:0] fix_slot_done_slot;

  output wire fix_syn_rd_valid;
  output wire [HFH_SLOT_W-1:0] fix_syn_rd_slot;
  output wire [WORD_W-1:0] fix_syn_rd_word;
  input wire [HFH_SYN_WORD_W-1:0] syn_fix_rd_data;

  input wire era_fix_wgt_valid;
  input wire [HFH_SLOT_W-1:0] era_fix_wgt_slot;
  input wire [HFH_FEC_POS_W-1:0] era_fix_wgt_pos;
  input wire [HFH_FEC_WGT_W-1:0] era_fix_wgt_data;
  input wire era_fix_done_valid;
  input wire [HFH_SLOT_W-1:0] era_fix_done_slot;
  input wire kes_fix_fail_valid;
  input wire [HFH_SLOT_W-1:0] kes_fix_fail_slot;
  input wire [HFH_FEC_COL_W-1:0] kes_fix_fail_column;
  input wire kes_fix_done_valid;
  input wire [HFH_SLOT_W-1:0] kes_fix_done_slot;
  output wire fix_kes_abandon_valid;
  output wire [HFH_SLOT_W-1:0] fix_kes_abandon_slot;
  input wire syn_fail_valid;
  input wire [HFH_CH_W-1:0] syn_fail_channel;

  output wire sus_rd_valid;
  input wire sus_rd_ready;
  output wire [HFH_SUS_ROW_W-1:0] sus_rd_row;
  output wire [HFH_SUS_WORD_IDX_W-1:0] sus_rd_word;
  input wire sus_rsp_valid;
  input wire [HFH_HOLD_WORD_W-1:0] sus_rsp_data;

  output wire fix_hdr_valid;
  input wire fix_hdr_ready;
  output wire [HFH_KIND_W-1:0] fix_hdr_kind;
  output wire [HFH_CH_W-1:0] fix_hdr_channel;
  output wire [HFH_SESS_W-1:0] fix_hdr_session;
  output wire [HFH_SEQ_W-1:0] fix_hdr_seq;
  output wire [HFH_CNT_W-1:0] fix_hdr_count;
  output wire [HFH_PLEN_W-1:0] fix_hdr_plen;
  output wire [HFH_TS_W-1:0] fix_hdr_time;

  output wire fix_beat_valid;
  input wire fix_beat_ready;
  output wire [HFH_DATA_W-1:0] fix_beat_data;
  output wire [HFH_KEEP_W-1:0] fix_beat_keep;
  output wire fix_beat_first;
  output wire fix_beat_last;

  output wire fec_fail_valid;
  output wire [HFH_CH_W-1:0] fec_fail_channel;
  output wire [EV_W-1:0] fix_event;
  output wire fix_idle;

  output wire fix_out_valid;
  output wire [HFH_SLOT_W-1:0] fix_out_slot;
  output wire [HFH_FEC_POS_W-1:0] fix_out_pos;
  output wire [WORD_W-1:0] fix_out_word;
  output wire [HFH_DATA_W-1:0] fix_out_data;

  // SCHEDULER
  wire iss_valid;
  wire [HFH_SLOT_W-1:0] iss_slot;
  wire [HFH_FEC_POS_W-1:0] iss_pos;
  wire [WORD_W-1:0] iss_word;
  wire iss_buf;
  wire [HFH_FEC_WGT_W-1:0] iss_wgt;
  wire iss_sus_en;
  wire [HFH_DATA_W-1:0] iss_sus_bytes;
  wire iss_pair_en;
  wire [TERMS-2:0] iss_pair_ok;
  wire rec_push_valid;
  wire [HFH_SLOT_W-1:0] rec_push_slot;
  wire rec_push_buf;
  wire [REC_W-1:0] rec_push_data;
  wire buf_free_valid;
  wire [HFH_SLOT_W-1:0] buf_free_slot;
  wire buf_free_buf;
  wire [SLOTS-1:0] slot_job_valid;
  wire [SLOTS-1:0] slot_abandon;
  wire [SLOTS-1:0] slot_slow;
  wire [SLOTS*HFH_CH_W-1:0] slot_channel;
  wire miss_valid;
  wire [HFH_CH_W-1:0] miss_channel;
  wire fill_buf;

  hfh_fix_sched u_sched (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .clear                 (clear),
      .arb_chan_clear_valid  (arb_chan_clear_valid),
      .arb_chan_clear_channel(arb_chan_clear_channel),
      .syn_job_valid         (syn_job_valid),
      .syn_job_slot          (syn_job_slot),
      .syn_job_data          (syn_job_data),
      .syn_fix_skip          (syn_fix_skip),
      .fix_slot_done_valid   (fix_slot_done_valid),
      .fix_slot_done_slot    (fix_slot_done_slot),
      .era_fix_wgt_valid     (era_fix_wgt_valid),
      .era_fix_wgt_slot      (era_fix_wgt_slot),
      .era_fix_wgt_pos       (era_fix_wgt_pos),
      .era_fix_wgt_data      (era_fix_wgt_data),
      .era_fix_done_valid    (era_fix_done_valid),
      .era_fix_done_slot     (era_fix_done_slot),
      .kes_fix_done_valid    (kes_fix_done_valid),
      .kes_fix_done_slot     (kes_fix_done_slot),
      .fix_syn_rd_valid      (fix_syn_rd_valid),
      .fix_syn_rd_slot       (fix_syn_rd_slot),
      .fix_syn_rd_word       (fix_syn_rd_word),
      .sus_rd_valid          (sus_rd_valid),
      .sus_rd_ready          (sus_rd_ready),
      .sus_rd_row            (sus_rd_row),
      .sus_rd_word           (sus_rd_word),
      .sus_rsp_valid         (sus_rsp_valid),
      .sus_rsp_data          (sus_rsp_data),
      .iss_valid             (iss_valid),
      .iss_slot              (iss_slot),
      .iss_pos               (iss_pos),
      .iss_word              (iss_word),
      .iss_buf               (iss_buf),
      .iss_wgt               (iss_wgt),
      .iss_sus_en            (iss_sus_en),
      .iss_sus_bytes         (iss_sus_bytes),
      .iss_pair_en           (iss_pair_en),
      .iss_pair_ok           (iss_pair_ok),
      .rec_push_valid        (rec_push_valid),
      .rec_push_slot         (rec_push_slot),
      .rec_push_buf          (rec_push_buf),
      .buf_free_valid        (buf_free_valid),
      .buf_free_slot         (buf_free_slot),
      .buf_free_buf          (buf_free_buf),
      .slot_job_valid        (slot_job_valid),
      .slot_abandon          (slot_abandon),
      .slot_slow             (slot_slow),
      .slot_channel          (slot_channel),
      .miss_valid            (miss_valid),
      .miss_channel          (miss_channel),
      .fix_kes_abandon_valid (fix_kes_abandon_valid),
      .fix_kes_abandon_slot  (fix_kes_abandon_slot)
  );

  // DOT PRODUCTS
  hfh_fix_dot u_dot (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (clear),
      .dot_in_valid    (iss_valid),
      .dot_in_slot     (iss_slot),
      .dot_in_pos      (iss_pos),
      .dot_in_word     (iss_word),
      .dot_in_buf      (iss_buf),
      .dot_in_wgt      (iss_wgt),
      .dot_in_sus_en   (iss_sus_en),
      .dot_in_sus_bytes(iss_sus_bytes),
      .dot_in_pair_en  (iss_pair_en),
      .dot_in_pair_ok  (iss_pair_ok),
      .dot_in_syn      (syn_fix_rd_data),
      .dot_out_valid   (fix_out_valid),
      .dot_out_slot    (fix_out_slot),
      .dot_out_pos     (fix_out_pos),
      .dot_out_word    (fix_out_word),
      .dot_out_buf     (fill_buf),
      .dot_out_data    (fix_out_data)
  );

  // REBUILD BUFFERS
  wire buf_we;
  wire [BUF_ADDR_W-1:0] buf_waddr;
  wire [BUF_W-1:0] buf_wdata;
  wire buf_re;
  wire [BUF_ADDR_W-1:0] buf_raddr;
  wire [BUF_W-1:0] buf_rdata;

  hfh_fix_fill u_fill (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (clear),
      .fill_valid    (fix_out_valid),
      .fill_slot     (fix_out_slot),
      .fill_pos      (fix_out_pos),
      .fill_word     (fix_out_word),
      .fill_buf      (fill_buf),
      .fill_data     (fix_out_data),
      .buf_we        (buf_we),
      .buf_waddr     (buf_waddr),
      .buf_wdata     (buf_wdata),
      .rec_push_valid(rec_push_valid),
      .rec_push_slot (rec_push_slot),
      .rec_push_buf  (rec_push_buf),
      .rec_push_data (rec_push_data)
  );

  hfh_ram_1r1w #(
      .WIDTH(BUF_W),
      .DEPTH(BUF_DEPTH)
  ) u_buffers (
      .clk  (clk),
      .we   (buf_we),
      .waddr(buf_waddr),
      .wdata(buf_wdata),
      .re   (buf_re),
      .raddr(buf_raddr),
      .rdata(buf_rdata)
  );

  // PACKETS WAITING FOR RELEASE
  wire rec_full;
  wire rec_empty;
  wire rec_pop;
  wire [REC_W-1:0] rec_data;
  wire [3:0] rec_count;

  hfh_fifo #(
      .WIDTH(REC_W),
      .DEPTH(REC_DEPTH)
  ) u_records (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .push     (rec_push_valid),
      .push_data(rec_push_data),
      .full     (rec_full),
      .pop      (rec_pop),
      .pop_data (rec_data),
      .empty    (rec_empty),
      .count    (rec_count)
  );

  // CHECK AND RELEASE

  hfh_fix_rel u_rel (
      .clk                (clk),
      .rst_n              (rst_n),
      .clear              (clear),
      .quiesce            (quiesce),
      .csr_chan_prof      (csr_chan_prof),
      .csr_prof           (csr_prof),
      .csr_time           (csr_time),
      .syn_job_valid      (syn_job_valid),
      .syn_job_slot       (syn_job_slot),
      .syn_job_data       (syn_job_data),
      .kes_fix_fail_valid (kes_fix_fail_valid),
      .kes_fix_fail_slot  (kes_fix_fail_slot),
      .kes_fix_fail_column(kes_fix_fail_column),
      .kes_fix_done_valid (kes_fix_done_valid),
      .kes_fix_done_slot  (kes_fix_done_slot),
      .slot_abandon       (slot_abandon),
      .slot_slow          (slot_slow),
      .slot_channel       (slot_channel),
      .miss_valid         (miss_valid),
      .miss_channel       (miss_channel),
      .syn_fail_valid     (syn_fail_valid),
      .syn_fail_channel   (syn_fail_channel),
      .rec_valid          (!rec_empty),
      .rec_data           (rec_data),
      .rec_pop            (rec_pop),
      .buf_re             (buf_re),
      .buf_raddr          (buf_raddr),
      .buf_rdata          (buf_rdata),
      .buf_free_valid     (buf_free_valid),
      .buf_free_slot      (buf_free_slot),
      .buf_free_buf       (buf_free_buf),
      .fix_hdr_valid      (fix_hdr_valid),
      .fix_hdr_ready      (fix_hdr_ready),
      .fix_hdr_kind       (fix_hdr_kind),
      .fix_hdr_channel    (fix_hdr_channel),
      .fix_hdr_session    (fix_hdr_session),
      .fix_hdr_seq        (fix_hdr_seq),
      .fix_hdr_count      (fix_hdr_count),
      .fix_hdr_plen       (fix_hdr_plen),
      .fix_hdr_time       (fix_hdr_time),
      .fix_beat_valid     (fix_beat_valid),
      .fix_beat_ready     (fix_beat_ready),
      .fix_beat_data      (fix_beat_data),
      .fix_beat_keep      (fix_beat_keep),
      .fix_beat_first     (fix_beat_first),
      .fix_beat_last      (fix_beat_last),
      .fec_fail_valid     (fec_fail_valid),
      .fec_fail_channel   (fec_fail_channel),
      .fix_event          (fix_event),
      .fix_idle           (fix_idle)
  );

  wire unused_fix = (^slot_job_valid) ^ rec_full ^ (^rec_count);

endmodule
