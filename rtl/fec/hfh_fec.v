// Packet-level Reed-Solomon recovery: syndromes, erasure weights, slow-path decoder and rebuild.

module hfh_fec (
    clk,
    rst_n,
    clear,
    quiesce,
    rx_beat_valid,
    rx_beat_data,
    rx_beat_keep,
    rx_beat_first,
    rx_beat_last,
    rx_hdr_valid,
    rx_hdr_kind,
    rx_hdr_channel,
    rx_hdr_session,
    rx_hdr_seq,
    rx_hdr_count,
    rx_hdr_plen,
    rx_hdr_poff,
    rx_hdr_time,
    rx_hdr_tag,
    rx_hdr_fec,
    rx_fc_valid,
    rx_fc_bad,
    rx_fc_tag,
    csr_chan_fec,
    csr_chan_prof,
    csr_prof,
    csr_time,
    csr_fec_b,
    csr_fec_settle,
    csr_block_timeout,
    arb_chan_clear_valid,
    arb_chan_clear_channel,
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
    sus_wr_valid,
    sus_wr_ready,
    sus_wr_row,
    sus_wr_data,
    sus_wr_last,
    sus_done_valid,
    sus_done_row,
    sus_done_ok,
    sus_free_valid,
    sus_free_row,
    sus_rd_valid,
    sus_rd_ready,
    sus_rd_row,
    sus_rd_word,
    sus_rsp_valid,
    sus_rsp_data,
    fec_busy,
    fec_fail_valid,
    fec_fail_channel,
    fx_event,
    fec_idle
);

  `include "hfh_defs.vh"
  `include "hfh_fec_defs.vh"

  localparam LINES = HFH_LINES;
  localparam FEC_LINES = 3;  // A, B and R feed the syndromes
  localparam FEC_W = 32;
  localparam EV_W = HFH_FX_EV_N * HFH_EV_CNT_W;
  localparam WORD_W = HFH_SYN_WORD_IDX_W;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire quiesce;

  // LINES
  input wire [LINES-1:0] rx_beat_valid;
  input wire [LINES*HFH_DATA_W-1:0] rx_beat_data;
  input wire [LINES*HFH_KEEP_W-1:0] rx_beat_keep;
  input wire [LINES-1:0] rx_beat_first;
  input wire [LINES-1:0] rx_beat_last;
  input wire [LINES-1:0] rx_hdr_valid;
  input wire [LINES*HFH_KIND_W-1:0] rx_hdr_kind;
  input wire [LINES*HFH_CH_W-1:0] rx_hdr_channel;
  input wire [LINES*HFH_SESS_W-1:0] rx_hdr_session;
  input wire [LINES*HFH_SEQ_W-1:0] rx_hdr_seq;
  input wire [LINES*HFH_CNT_W-1:0] rx_hdr_count;
  input wire [LINES*HFH_PLEN_W-1:0] rx_hdr_plen;
  input wire [LINES*HFH_POFF_W-1:0] rx_hdr_poff;
  input wire [LINES*HFH_TS_W-1:0] rx_hdr_time;
  input wire [LINES*HFH_TAG_W-1:0] rx_hdr_tag;
  input wire [LINES*FEC_W-1:0] rx_hdr_fec;
  input wire [LINES-1:0] rx_fc_valid;
  input wire [LINES-1:0] rx_fc_bad;
  input wire [LINES*HFH_TAG_W-1:0] rx_fc_tag;

  // SETTINGS
  input wire [HFH_CHANNELS-1:0] csr_chan_fec;
  input wire [HFH_CHANNELS*HFH_PROF_IDX_W-1:0] csr_chan_prof;
  input wire [HFH_PROFILES*HFH_PROF_W-1:0] csr_prof;
  input wire [HFH_TS_W-1:0] csr_time;
  input wire [7:0] csr_fec_b;
  input wire [15:0] csr_fec_settle;
  input wire [23:0] csr_block_timeout;
  input wire arb_chan_clear_valid;
  input wire [HFH_CH_W-1:0] arb_chan_clear_channel;

  // REBUILT PACKETS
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

  // SUSPECT ROWS IN THE HOLD STORE
  output wire sus_wr_valid;
  input wire sus_wr_ready;
  output wire [HFH_SUS_ROW_W-1:0] sus_wr_row;
  output wire [HFH_DATA_W-1:0] sus_wr_data;
  output wire sus_wr_last;
  input wire sus_done_valid;
  input wire [HFH_SUS_ROW_W-1:0] sus_done_row;
  input wire sus_done_ok;
  output wire sus_free_valid;
  output wire [HFH_SUS_ROW_W-1:0] sus_free_row;
  output wire sus_rd_valid;
  input wire sus_rd_ready;
  output wire [HFH_SUS_ROW_W-1:0] sus_rd_row;
  output wire [HFH_SUS_WORD_IDX_W-1:0] sus_rd_word;
  input wire sus_rsp_valid;
  input wire [HFH_HOLD_WORD_W-1:0] sus_rsp_data;

  // STATUS
  output wire [HFH_CHANNELS-1:0] fec_busy;
  output wire fec_fail_valid;
  output wire [HFH_CH_W-1:0] fec_fail_channel;
  output wire [EV_W-1:0] fx_event;
  output wire fec_idle;

  // JOBS
  wire syn_job_valid;
  wire [HFH_SLOT_W-1:0] syn_job_slot;
  wire [HFH_FEC_JOB_W-1:0] syn_job_data;
  wire [HFH_SLOTS*HFH_FEC_POSITIONS-1:0] syn_fix_skip;
  wire syn_fail_valid;
  wire [HFH_CH_W-1:0] syn_fail_channel;
  wire fix_slot_done_valid;
  wire [HFH_SLOT_W-1:0] fix_slot_done_slot;
  wire [EV_W-1:0] syn_event;
  wire [EV_W-1:0] fix_event;

  // SYNDROME WORDS
  wire fix_syn_rd_valid;
  wire [HFH_SLOT_W-1:0] fix_syn_rd_slot;
  wire [WORD_W-1:0] fix_syn_rd_word;
  wire [HFH_SYN_WORD_W-1:0] syn_fix_rd_data;
  wire kes_syn_rd_valid;
  wire [HFH_SLOT_W-1:0] kes_syn_rd_slot;
  wire [WORD_W-1:0] kes_syn_rd_word;
  wire [HFH_SYN_WORD_W-1:0] syn_kes_rd_data;
  wire kes_syn_wr_valid;
  wire [HFH_SLOT_W-1:0] kes_syn_wr_slot;
  wire [WORD_W-1:0] kes_syn_wr_word;
  wire [HFH_SYN_WORD_W-1:0] kes_syn_wr_data;

  // WEIGHTS, LOCATORS AND DECODE RESULTS
  wire era_fix_wgt_valid;
  wire [HFH_SLOT_W-1:0] era_fix_wgt_slot;
  wire [HFH_FEC_POS_W-1:0] era_fix_wgt_pos;
  wire [HFH_FEC_WGT_W-1:0] era_fix_wgt_data;
  wire era_fix_done_valid;
  wire [HFH_SLOT_W-1:0] era_fix_done_slot;
  wire era_kes_valid;
  wire kes_era_ready;
  wire [HFH_SLOT_W-1:0] era_kes_slot;
  wire [HFH_FEC_KN_W-1:0] era_kes_n;
  wire [HFH_FEC_KN_W-1:0] era_kes_k;
  wire [7:0] era_kes_b;
  wire [4:0] era_kes_e;
  wire [HFH_FEC_POSITIONS-1:0] era_kes_erase;
  wire [HFH_FEC_WGT_W-1:0] era_kes_locator;
  wire kes_fix_fail_valid;
  wire [HFH_SLOT_W-1:0] kes_fix_fail_slot;
  wire [HFH_FEC_COL_W-1:0] kes_fix_fail_column;
  wire kes_fix_done_valid;
  wire [HFH_SLOT_W-1:0] kes_fix_done_slot;
  wire fix_kes_abandon_valid;
  wire [HFH_SLOT_W-1:0] fix_kes_abandon_slot;
  wire era_idle;
  wire kes_idle;
  wire fix_out_valid;
  wire [HFH_SLOT_W-1:0] fix_out_slot;
  wire [HFH_FEC_POS_W-1:0] fix_out_pos;
  wire [WORD_W-1:0] fix_out_word;
  wire [HFH_DATA_W-1:0] fix_out_data;

  // SYNDROMES
  hfh_syn u_syn (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .clear                 (clear),
      .rx_beat_valid         (rx_beat_valid[0+:FEC_LINES]),
      .rx_beat_data          (rx_beat_data[0+:FEC_LINES*HFH_DATA_W]),
      .rx_beat_first         (rx_beat_first[0+:FEC_LINES]),
      .rx_beat_last          (rx_beat_last[0+:FEC_LINES]),
      .rx_hdr_valid          (rx_hdr_valid[0+:FEC_LINES]),
      .rx_hdr_kind           (rx_hdr_kind[0+:FEC_LINES*HFH_KIND_W]),
      .rx_hdr_channel        (rx_hdr_channel[0+:FEC_LINES*HFH_CH_W]),
      .rx_hdr_seq            (rx_hdr_seq[0+:FEC_LINES*HFH_SEQ_W]),
      .rx_hdr_count          (rx_hdr_count[0+:FEC_LINES*HFH_CNT_W]),
      .rx_hdr_plen           (rx_hdr_plen[0+:FEC_LINES*HFH_PLEN_W]),
      .rx_hdr_poff           (rx_hdr_poff[0+:FEC_LINES*HFH_POFF_W]),
      .rx_hdr_fec            (rx_hdr_fec[HFH_LINE_R*FEC_W+:FEC_W]),
      .rx_fc_valid           (rx_fc_valid[0+:FEC_LINES]),
      .rx_fc_bad             (rx_fc_bad[0+:FEC_LINES]),
      .csr_chan_fec          (csr_chan_fec),
      .csr_fec_b             (csr_fec_b),
      .csr_fec_settle        (csr_fec_settle),
      .csr_block_timeout     (csr_block_timeout),
      .arb_chan_clear_valid  (arb_chan_clear_valid),
      .arb_chan_clear_channel(arb_chan_clear_channel),
      .syn_job_valid         (syn_job_valid),
      .syn_job_slot          (syn_job_slot),
      .syn_job_data          (syn_job_data),
      .syn_fix_skip          (syn_fix_skip),
      .syn_fail_valid        (syn_fail_valid),
      .syn_fail_channel      (syn_fail_channel),
      .fix_slot_done_valid   (fix_slot_done_valid),
      .fix_slot_done_slot    (fix_slot_done_slot),
      .fix_syn_rd_valid      (fix_syn_rd_valid),
      .fix_syn_rd_slot       (fix_syn_rd_slot),
      .fix_syn_rd_word       (fix_syn_rd_word),
      .syn_fix_rd_data       (syn_fix_rd_data),
      .kes_syn_rd_valid      (kes_syn_rd_valid),
      .kes_syn_rd_slot       (kes_syn_rd_slot),
      .kes_syn_rd_word       (kes_syn_rd_word),
      .syn_kes_rd_data       (syn_kes_rd_data),
      .kes_syn_wr_valid      (kes_syn_wr_valid),
      .kes_syn_wr_slot       (kes_syn_wr_slot),
      .kes_syn_wr_word       (kes_syn_wr_word),
      .kes_syn_wr_data       (kes_syn_wr_data),
      .sus_wr_valid          (sus_wr_valid),
      .sus_wr_ready          (sus_wr_ready),
      .sus_wr_row            (sus_wr_row),
      .sus_wr_data           (sus_wr_data),
      .sus_wr_last           (sus_wr_last),
      .sus_done_valid        (sus_done_valid),
      .sus_done_row          (sus_done_row),
      .sus_done_ok           (sus_done_ok),
      .sus_free_valid        (sus_free_valid),
      .sus_free_row          (sus_free_row),
      .fec_busy              (fec_busy),
      .syn_event             (syn_event)
  );

  // ERASURE LOCATOR AND WEIGHTS
  hfh_era u_era (
      .clk               (clk),
      .rst_n             (rst_n),
      .clear             (clear),
      .syn_job_valid     (syn_job_valid),
      .syn_job_slot      (syn_job_slot),
      .syn_job_data      (syn_job_data),
      .era_fix_wgt_valid (era_fix_wgt_valid),
      .era_fix_wgt_slot  (era_fix_wgt_slot),
      .era_fix_wgt_pos   (era_fix_wgt_pos),
      .era_fix_wgt_data  (era_fix_wgt_data),
      .era_fix_done_valid(era_fix_done_valid),
      .era_fix_done_slot (era_fix_done_slot),
      .era_kes_valid     (era_kes_valid),
      .kes_era_ready     (kes_era_ready),
      .era_kes_slot      (era_kes_slot),
      .era_kes_n         (era_kes_n),
      .era_kes_k         (era_kes_k),
      .era_kes_b         (era_kes_b),
      .era_kes_e         (era_kes_e),
      .era_kes_erase     (era_kes_erase),
      .era_kes_locator   (era_kes_locator),
      .era_idle          (era_idle)
  );

  // SLOW-PATH DECODER
  hfh_kes u_kes (
      .clk                  (clk),
      .rst_n                (rst_n),
      .clear                (clear),
      .era_kes_valid        (era_kes_valid),
      .kes_era_ready        (kes_era_ready),
      .era_kes_slot         (era_kes_slot),
      .era_kes_n            (era_kes_n),
      .era_kes_k            (era_kes_k),
      .era_kes_b            (era_kes_b),
      .era_kes_e            (era_kes_e),
      .era_kes_erase        (era_kes_erase),
      .era_kes_locator      (era_kes_locator),
      .kes_syn_rd_valid     (kes_syn_rd_valid),
      .kes_syn_rd_slot      (kes_syn_rd_slot),
      .kes_syn_rd_word      (kes_syn_rd_word),
      .syn_kes_rd_data      (syn_kes_rd_data),
      .kes_syn_wr_valid     (kes_syn_wr_valid),
      .kes_syn_wr_slot      (kes_syn_wr_slot),
      .kes_syn_wr_word      (kes_syn_wr_word),
      .kes_syn_wr_data      (kes_syn_wr_data),
      .kes_fix_fail_valid   (kes_fix_fail_valid),
      .kes_fix_fail_slot    (kes_fix_fail_slot),
      .kes_fix_fail_column  (kes_fix_fail_column),
      .kes_fix_done_valid   (kes_fix_done_valid),
      .kes_fix_done_slot    (kes_fix_done_slot),
      .fix_kes_abandon_valid(fix_kes_abandon_valid),
      .fix_kes_abandon_slot (fix_kes_abandon_slot),
      .kes_idle             (kes_idle)
  );

  // REBUILD, CHECK AND RELEASE
  hfh_fix u_fix (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .clear                 (clear),
      .quiesce               (quiesce),
      .csr_chan_prof         (csr_chan_prof),
      .csr_prof              (csr_prof),
      .csr_time              (csr_time),
      .arb_chan_clear_valid  (arb_chan_clear_valid),
      .arb_chan_clear_channel(arb_chan_clear_channel),
      .syn_job_valid         (syn_job_valid),
      .syn_job_slot          (syn_job_slot),
      .syn_job_data          (syn_job_data),
      .syn_fix_skip          (syn_fix_skip),
      .fix_slot_done_valid   (fix_slot_done_valid),
      .fix_slot_done_slot    (fix_slot_done_slot),
      .fix_syn_rd_valid      (fix_syn_rd_valid),
      .fix_syn_rd_slot       (fix_syn_rd_slot),
      .fix_syn_rd_word       (fix_syn_rd_word),
      .syn_fix_rd_data       (syn_fix_rd_data),
      .era_fix_wgt_valid     (era_fix_wgt_valid),
      .era_fix_wgt_slot      (era_fix_wgt_slot),
      .era_fix_wgt_pos       (era_fix_wgt_pos),
      .era_fix_wgt_data      (era_fix_wgt_data),
      .era_fix_done_valid    (era_fix_done_valid),
      .era_fix_done_slot     (era_fix_done_slot),
      .kes_fix_fail_valid    (kes_fix_fail_valid),
      .kes_fix_fail_slot     (kes_fix_fail_slot),
      .kes_fix_fail_column   (kes_fix_fail_column),
      .kes_fix_done_valid    (kes_fix_done_valid),
      .kes_fix_done_slot     (kes_fix_done_slot),
      .fix_kes_abandon_valid (fix_kes_abandon_valid),
      .fix_kes_abandon_slot  (fix_kes_abandon_slot),
      .syn_fail_valid        (syn_fail_valid),
      .syn_fail_channel      (syn_fail_channel),
      .sus_rd_valid          (sus_rd_valid),
      .sus_rd_ready          (sus_rd_ready),
      .sus_rd_row            (sus_rd_row),
      .sus_rd_word           (sus_rd_word),
      .sus_rsp_valid         (sus_rsp_valid),
      .sus_rsp_data          (sus_rsp_data),
      .fix_hdr_valid         (fix_hdr_valid),
      .fix_hdr_ready         (fix_hdr_ready),
      .fix_hdr_kind          (fix_hdr_kind),
      .fix_hdr_channel       (fix_hdr_channel),
      .fix_hdr_session       (fix_hdr_session),
      .fix_hdr_seq           (fix_hdr_seq),
      .fix_hdr_count         (fix_hdr_count),
      .fix_hdr_plen          (fix_hdr_plen),
      .fix_hdr_time          (fix_hdr_time),
      .fix_beat_valid        (fix_beat_valid),
      .fix_beat_ready        (fix_beat_ready),
      .fix_beat_data         (fix_beat_data),
      .fix_beat_keep         (fix_beat_keep),
      .fix_beat_first        (fix_beat_first),
      .fix_beat_last         (fix_beat_last),
      .fec_fail_valid        (fec_fail_valid),
      .fec_fail_channel      (fec_fail_channel),
      .fix_event             (fix_event),
      .fix_idle              (fec_idle),
      .fix_out_valid         (fix_out_valid),
      .fix_out_slot          (fix_out_slot),
      .fix_out_pos           (fix_out_pos),
      .fix_out_word          (fix_out_word),
      .fix_out_data          (fix_out_data)
  );

  // The units raise disjoint counter events.
  assign fx_event = syn_event | fix_event;

  // The recovery line, the keep, session, time and tag fields are not used by the FEC
  // units, and the rebuilt-word tap serves testbenches only.
  wire unused_fec = (^rx_beat_keep) ^ (^rx_hdr_session) ^ (^rx_hdr_time) ^ (^rx_hdr_tag) ^
      (^rx_fc_tag) ^ rx_beat_valid[HFH_LINE_REC] ^ (^rx_beat_data[HFH_LINE_REC*HFH_DATA_W+:
      HFH_DATA_W]) ^ rx_beat_first[HFH_LINE_REC] ^ rx_beat_last[HFH_LINE_REC] ^
      rx_hdr_valid[HFH_LINE_REC] ^ (^rx_hdr_kind[HFH_LINE_REC*HFH_KIND_W+:HFH_KIND_W]) ^
      (^rx_hdr_channel[HFH_LINE_REC*HFH_CH_W+:HFH_CH_W]) ^
      (^rx_hdr_seq[HFH_LINE_REC*HFH_SEQ_W+:HFH_SEQ_W]) ^
      (^rx_hdr_count[HFH_LINE_REC*HFH_CNT_W+:HFH_CNT_W]) ^
      (^rx_hdr_plen[HFH_LINE_REC*HFH_PLEN_W+:HFH_PLEN_W]) ^
      (^rx_hdr_poff[HFH_LINE_REC*HFH_POFF_W+:HFH_POFF_W]) ^ (^rx_hdr_fec[0+:HFH_LINE_R*FEC_W]) ^
      (^rx_hdr_fec[HFH_LINE_REC*FEC_W+:FEC_W]) ^ rx_fc_valid[HFH_LINE_REC] ^
      rx_fc_bad[HFH_LINE_REC] ^ era_idle ^ kes_idle ^ fix_out_valid ^ (^fix_out_slot) ^
      (^fix_out_pos) ^ (^fix_out_word) ^ (^fix_out_data);

endmodule
