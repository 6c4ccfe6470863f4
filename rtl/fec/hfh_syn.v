// Streaming syndromes of the radio blocks in flight.

module hfh_syn (
    clk,
    rst_n,
    clear,
    rx_beat_valid,
    rx_beat_data,
    rx_beat_first,
    rx_beat_last,
    rx_hdr_valid,
    rx_hdr_kind,
    rx_hdr_channel,
    rx_hdr_seq,
    rx_hdr_count,
    rx_hdr_plen,
    rx_hdr_poff,
    rx_hdr_fec,
    rx_fc_valid,
    rx_fc_bad,
    csr_chan_fec,
    csr_fec_b,
    csr_fec_settle,
    csr_block_timeout,
    arb_chan_clear_valid,
    arb_chan_clear_channel,
    syn_job_valid,
    syn_job_slot,
    syn_job_data,
    syn_fix_skip,
    syn_fail_valid,
    syn_fail_channel,
    fix_slot_done_valid,
    fix_slot_done_slot,
    fix_syn_rd_valid,
    fix_syn_rd_slot,
    fix_syn_rd_word,
    syn_fix_rd_data,
    kes_syn_rd_valid,
    kes_syn_rd_slot,
    kes_syn_rd_word,
    syn_kes_rd_data,
    kes_syn_wr_valid,
    kes_syn_wr_slot,
    kes_syn_wr_word,
    kes_syn_wr_data,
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
    fec_busy,
    syn_event
);

  `include "hfh_defs.vh"
  `include "hfh_fec_defs.vh"

  localparam LINES = 3;  // A, B and R
  localparam ENTRY_W = 3;
  localparam BEATS_W = 8;
  localparam RING_ADDR_W = 9;
  localparam SLOT_W = HFH_SLOT_W;
  localparam POS_W = HFH_FEC_POS_W;
  localparam BLK_W = HFH_FEC_BLK_W;
  localparam KN_W = HFH_FEC_KN_W;
  localparam POSITIONS = HFH_FEC_POSITIONS;
  localparam WORD_W = HFH_SYN_WORD_IDX_W;
  localparam SYN_W = HFH_SYN_WORD_W;
  localparam POWERS_W = 128;
  localparam TRAILER_W = 48;
  localparam STEP_KIND_W = 2;
  localparam STATE_W = 2;
  localparam COPY_W = ENTRY_W + HFH_SUS_ROW_W + 1;
  localparam EVENTS_W = HFH_FX_EV_N * HFH_EV_CNT_W;
  localparam EPOCH_W = 4;

  input wire clk;
  input wire rst_n;
  input wire clear;

  input wire [LINES-1:0] rx_beat_valid;
  input wire [LINES*HFH_DATA_W-1:0] rx_beat_data;
  input wire [LINES-1:0] rx_beat_first;
  input wire [LINES-1:0] rx_beat_last;
  input wire [LINES-1:0] rx_hdr_valid;
  input wire [LINES*HFH_KIND_W-1:0] rx_hdr_kind;
  input wire [LINES*HFH_CH_W-1:0] rx_hdr_channel;
  input wire [LINES*HFH_SEQ_W-1:0] rx_hdr_seq;
  input wire [LINES*HFH_CNT_W-1:0] rx_hdr_count;
  input wire [LINES*HFH_PLEN_W-1:0] rx_hdr_plen;
  input wire [LINES*HFH_POFF_W-1:0] rx_hdr_poff;
  input wire [31:0] rx_hdr_fec;
  input wire [LINES-1:0] rx_fc_valid;
  input wire [LINES-1:0] rx_fc_bad;

  input wire [HFH_CHANNELS-1:0] csr_chan_fec;
  input wire [7:0] csr_fec_b;
  input wire [15:0] csr_fec_settle;
  input wire [23:0] csr_block_timeout;
  input wire arb_chan_clear_valid;
  input wire [HFH_CH_W-1:0] arb_chan_clear_channel;

  output wire syn_job_valid;
  output wire [SLOT_W-1:0] syn_job_slot;
  output wire [HFH_FEC_JOB_W-1:0] syn_job_data;
  output wire [HFH_SLOTS*POSITIONS-1:0] syn_fix_skip;
  output wire syn_fail_valid;
  output wire [HFH_CH_W-1:0] syn_fail_channel;
  input wire fix_slot_done_valid;
  input wire [SLOT_W-1:0] fix_slot_done_slot;

  input wire fix_syn_rd_valid;
  input wire [SLOT_W-1:0] fix_syn_rd_slot;
  input wire [WORD_W-1:0] fix_syn_rd_word;
  output wire [SYN_W-1:0] syn_fix_rd_data;
  input wire kes_syn_rd_valid;
  input wire [SLOT_W-1:0] kes_syn_rd_slot;
  input wire [WORD_W-1:0] kes_syn_rd_word;
  output wire [SYN_W-1:0] syn_kes_rd_data;
  input wire kes_syn_wr_valid;
  input wire [SLOT_W-1:0] kes_syn_wr_slot;
  input wire [WORD_W-1:0] kes_syn_wr_word;
  input wire [SYN_W-1:0] kes_syn_wr_data;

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

  output wire [HFH_CHANNELS-1:0] fec_busy;
  output wire [EVENTS_W-1:0] syn_event;

  // LINE RINGS
  wire [LINES-1:0] req_valid;
  wire [LINES-1:0] req_ready;
  wire [LINES*ENTRY_W-1:0] req_entry;
  wire [LINES*HFH_KIND_W-1:0] req_kind;
  wire [LINES*HFH_CH_W-1:0] req_channel;
  wire [LINES*HFH_SEQ_W-1:0] req_seq;
  wire [LINES*HFH_CNT_W-1:0] req_count;
  wire [LINES*32-1:0] req_fec;

  wire [LINES-1:0] res_valid;
  wire [ENTRY_W-1:0] res_entry;
  wire res_placed;
  wire res_added;
  wire [SLOT_W-1:0] res_slot;
  wire [POS_W-1:0] res_pos;
  wire [POWERS_W-1:0] res_powers;
  wire [EPOCH_W-1:0] res_epoch;
  wire [LINES*EPOCH_W-1:0] step_epoch;
  wire [LINES*BEATS_W-1:0] step_remaining;
  wire [LINES-1:0] plan_valid;
  wire [LINES*ENTRY_W-1:0] plan_entry;
  wire [LINES-1:0] plan_running;
  wire [LINES-1:0] plan_complete;
  wire [LINES*RING_ADDR_W-1:0] plan_room;
  wire [LINES*BEATS_W-1:0] plan_left;
  wire [HFH_SLOTS*EPOCH_W-1:0] slot_epoch;

  wire [LINES-1:0] step_valid;
  wire [LINES-1:0] step_take;
  wire [LINES*STEP_KIND_W-1:0] step_kind;
  wire [LINES*WORD_W-1:0] step_word;
  wire [LINES*ENTRY_W-1:0] step_entry;
  wire [LINES-1:0] step_first;
  wire [LINES-1:0] step_last;
  wire [LINES*SLOT_W-1:0] step_slot;
  wire [LINES*POS_W-1:0] step_pos;
  wire [LINES*POWERS_W-1:0] step_powers;
  wire [LINES*HFH_PLEN_W-1:0] step_plen;
  wire [LINES*HFH_POFF_W-1:0] step_poff;
  wire [LINES-1:0] step_parity;
  wire [LINES*HFH_DATA_W-1:0] ring_data;

  wire [LINES-1:0] done_valid;
  wire [LINES*ENTRY_W-1:0] done_entry;
  wire [LINES-1:0] done_ok;
  wire [LINES-1:0] trailer_valid;
  wire [LINES*ENTRY_W-1:0] trailer_entry;
  wire [LINES*TRAILER_W-1:0] trailer_data;

  wire [LINES-1:0] evt_valid;
  wire [LINES*SLOT_W-1:0] evt_slot;
  wire [LINES*POS_W-1:0] evt_pos;
  wire [LINES-1:0] evt_resolve;
  wire [LINES-1:0] evt_bad;
  wire [LINES*ENTRY_W-1:0] evt_entry;
  wire [LINES-1:0] drop_valid;
  wire [LINES*SLOT_W-1:0] drop_slot;
  wire [LINES*POS_W-1:0] drop_pos;

  wire [LINES-1:0] release_valid;
  wire [LINES*ENTRY_W-1:0] release_entry;
  wire [LINES-1:0] copy_busy;
  wire [LINES*ENTRY_W-1:0] copy_entry;
  wire [LINES-1:0] copy_rd_valid;
  wire [LINES*BEATS_W-1:0] copy_rd_t;
  wire [LINES-1:0] copy_rd_grant;
  wire [LINES*HFH_PLEN_W-1:0] copy_plen;
  wire [LINES*HFH_POFF_W-1:0] copy_poff;
  wire [LINES-1:0] copy_parity;
  wire [LINES*BEATS_W-1:0] copy_need;
  wire [LINES*BEATS_W-1:0] copy_count;
  wire [LINES-1:0] copy_ended;
  wire [LINES-1:0] copy_dead;
  wire [LINES*TRAILER_W-1:0] copy_trailer;

  wire [HFH_SLOTS-1:0] slot_busy;
  wire [HFH_SLOTS-1:0] slot_accum;
  wire [HFH_SLOTS-1:0] slot_take;

  genvar gl;
  generate
    for (gl = 0; gl < LINES; gl = gl + 1) begin : g_line
      wire [31:0] line_fec;

      // Only R headers carry the FEC field.
      if (gl == HFH_LINE_R) begin : g_radio
        assign line_fec = rx_hdr_fec;
      end else begin : g_venue
        assign line_fec = 32'd0;
      end

      hfh_syn_ring u_ring (
          .clk              (clk),
          .rst_n            (rst_n),
          .clear            (clear),
          .beat_valid       (rx_beat_valid[gl]),
          .beat_data        (rx_beat_data[gl*HFH_DATA_W+:HFH_DATA_W]),
          .beat_first       (rx_beat_first[gl]),
          .beat_last        (rx_beat_last[gl]),
          .hdr_valid        (rx_hdr_valid[gl]),
          .hdr_kind         (rx_hdr_kind[gl*HFH_KIND_W+:HFH_KIND_W]),
          .hdr_channel      (rx_hdr_channel[gl*HFH_CH_W+:HFH_CH_W]),
          .hdr_seq          (rx_hdr_seq[gl*HFH_SEQ_W+:HFH_SEQ_W]),
          .hdr_count        (rx_hdr_count[gl*HFH_CNT_W+:HFH_CNT_W]),
          .hdr_plen         (rx_hdr_plen[gl*HFH_PLEN_W+:HFH_PLEN_W]),
          .hdr_poff         (rx_hdr_poff[gl*HFH_POFF_W+:HFH_POFF_W]),
          .hdr_fec          (line_fec),
          .fc_valid         (rx_fc_valid[gl]),
          .fc_bad           (rx_fc_bad[gl]),
          .req_valid        (req_valid[gl]),
          .req_ready        (req_ready[gl]),
          .req_entry        (req_entry[gl*ENTRY_W+:ENTRY_W]),
          .req_kind         (req_kind[gl*HFH_KIND_W+:HFH_KIND_W]),
          .req_channel      (req_channel[gl*HFH_CH_W+:HFH_CH_W]),
          .req_seq          (req_seq[gl*HFH_SEQ_W+:HFH_SEQ_W]),
          .req_count        (req_count[gl*HFH_CNT_W+:HFH_CNT_W]),
          .req_fec          (req_fec[gl*32+:32]),
          .res_valid        (res_valid[gl]),
          .res_entry        (res_entry),
          .res_placed       (res_placed),
          .res_added        (res_added),
          .res_slot         (res_slot),
          .res_pos          (res_pos),
          .res_powers       (res_powers),
          .res_epoch        (res_epoch),
          .slot_accum       (slot_accum),
          .slot_epoch       (slot_epoch),
          .step_valid       (step_valid[gl]),
          .step_take        (step_take[gl]),
          .step_kind        (step_kind[gl*STEP_KIND_W+:STEP_KIND_W]),
          .step_word        (step_word[gl*WORD_W+:WORD_W]),
          .step_entry       (step_entry[gl*ENTRY_W+:ENTRY_W]),
          .step_first       (step_first[gl]),
          .step_last        (step_last[gl]),
          .step_slot        (step_slot[gl*SLOT_W+:SLOT_W]),
          .step_pos         (step_pos[gl*POS_W+:POS_W]),
          .step_powers      (step_powers[gl*POWERS_W+:POWERS_W]),
          .step_plen        (step_plen[gl*HFH_PLEN_W+:HFH_PLEN_W]),
          .step_poff        (step_poff[gl*HFH_POFF_W+:HFH_POFF_W]),
          .step_parity      (step_parity[gl]),
          .step_epoch       (step_epoch[gl*EPOCH_W+:EPOCH_W]),
          .step_remaining   (step_remaining[gl*BEATS_W+:BEATS_W]),
          .plan_valid       (plan_valid[gl]),
          .plan_entry       (plan_entry[gl*ENTRY_W+:ENTRY_W]),
          .plan_running     (plan_running[gl]),
          .plan_complete    (plan_complete[gl]),
          .plan_room        (plan_room[gl*RING_ADDR_W+:RING_ADDR_W]),
          .plan_left        (plan_left[gl*BEATS_W+:BEATS_W]),
          .done_valid       (done_valid[gl]),
          .done_entry       (done_entry[gl*ENTRY_W+:ENTRY_W]),
          .done_ok          (done_ok[gl]),
          .trailer_valid    (trailer_valid[gl]),
          .trailer_entry    (trailer_entry[gl*ENTRY_W+:ENTRY_W]),
          .trailer_data     (trailer_data[gl*TRAILER_W+:TRAILER_W]),
          .evt_valid        (evt_valid[gl]),
          .evt_slot         (evt_slot[gl*SLOT_W+:SLOT_W]),
          .evt_pos          (evt_pos[gl*POS_W+:POS_W]),
          .evt_resolve      (evt_resolve[gl]),
          .evt_bad          (evt_bad[gl]),
          .evt_entry        (evt_entry[gl*ENTRY_W+:ENTRY_W]),
          .drop_valid       (drop_valid[gl]),
          .drop_slot        (drop_slot[gl*SLOT_W+:SLOT_W]),
          .drop_pos         (drop_pos[gl*POS_W+:POS_W]),
          .sus_release_valid(release_valid[gl]),
          .sus_release_entry(release_entry[gl*ENTRY_W+:ENTRY_W]),
          .copy_busy        (copy_busy[gl]),
          .copy_entry       (copy_entry[gl*ENTRY_W+:ENTRY_W]),
          .copy_rd_valid    (copy_rd_valid[gl]),
          .copy_rd_t        (copy_rd_t[gl*BEATS_W+:BEATS_W]),
          .copy_rd_grant    (copy_rd_grant[gl]),
          .copy_plen        (copy_plen[gl*HFH_PLEN_W+:HFH_PLEN_W]),
          .copy_poff        (copy_poff[gl*HFH_POFF_W+:HFH_POFF_W]),
          .copy_parity      (copy_parity[gl]),
          .copy_need        (copy_need[gl*BEATS_W+:BEATS_W]),
          .copy_count       (copy_count[gl*BEATS_W+:BEATS_W]),
          .copy_ended       (copy_ended[gl]),
          .copy_dead        (copy_dead[gl]),
          .copy_trailer     (copy_trailer[gl*TRAILER_W+:TRAILER_W]),
          .rd_data          (ring_data[gl*HFH_DATA_W+:HFH_DATA_W])
      );
    end
  endgenerate

  // PLACEMENT
  wire [HFH_SLOTS*HFH_CH_W-1:0] slot_channel;
  wire [HFH_SLOTS*BLK_W-1:0] slot_block;
  wire [HFH_SLOTS*KN_W-1:0] slot_k;
  wire [HFH_SLOTS*KN_W-1:0] slot_n;
  wire [HFH_SLOTS*8-1:0] slot_b;
  wire [HFH_SLOTS*POSITIONS*STATE_W-1:0] pos_state;
  wire take_valid;
  wire [SLOT_W-1:0] take_slot;
  wire [HFH_CH_W-1:0] take_channel;
  wire [BLK_W-1:0] take_block;
  wire [KN_W-1:0] take_k;
  wire [KN_W-1:0] take_n;
  wire [7:0] take_b;
  wire add_valid;
  wire [SLOT_W-1:0] add_slot;
  wire [POS_W-1:0] add_pos;
  wire [1:0] add_line;
  wire rblk_valid;
  wire [HFH_CH_W-1:0] rblk_channel;
  wire [BLK_W-1:0] rblk_block;
  wire fin_valid;
  wire [HFH_CH_W-1:0] fin_channel;
  wire [BLK_W-1:0] fin_block;
  wire shortage;
  wire dec_valid;
  wire [1:0] dec_line;
  wire [ENTRY_W-1:0] dec_entry;
  wire dec_placed;
  wire dec_added;
  wire [SLOT_W-1:0] dec_slot;
  wire [POS_W-1:0] dec_pos;
  wire [EPOCH_W-1:0] dec_epoch;
  wire [POS_W-1:0] dec_m;
  wire [13:0] dec_bm;

  hfh_syn_place u_place (
      .clk               (clk),
      .rst_n             (rst_n),
      .clear             (clear),
      .req_valid         (req_valid),
      .req_ready         (req_ready),
      .req_entry         (req_entry),
      .req_kind          (req_kind),
      .req_channel       (req_channel),
      .req_seq           (req_seq),
      .req_count         (req_count),
      .req_fec           (req_fec),
      .dec_valid         (dec_valid),
      .dec_line          (dec_line),
      .dec_entry         (dec_entry),
      .dec_placed        (dec_placed),
      .dec_added         (dec_added),
      .dec_slot          (dec_slot),
      .dec_pos           (dec_pos),
      .dec_epoch         (dec_epoch),
      .dec_m             (dec_m),
      .dec_bm            (dec_bm),
      .csr_chan_fec      (csr_chan_fec),
      .csr_fec_b         (csr_fec_b),
      .chan_clear_valid  (arb_chan_clear_valid),
      .chan_clear_channel(arb_chan_clear_channel),
      .fin_valid         (fin_valid),
      .fin_channel       (fin_channel),
      .fin_block         (fin_block),
      .slot_busy         (slot_busy),
      .slot_take         (slot_take),
      .slot_accum        (slot_accum),
      .slot_channel      (slot_channel),
      .slot_block        (slot_block),
      .slot_k            (slot_k),
      .slot_n            (slot_n),
      .slot_b            (slot_b),
      .slot_epoch        (slot_epoch),
      .pos_state         (pos_state),
      .take_valid        (take_valid),
      .take_slot         (take_slot),
      .take_channel      (take_channel),
      .take_block        (take_block),
      .take_k            (take_k),
      .take_n            (take_n),
      .take_b            (take_b),
      .add_valid         (add_valid),
      .add_slot          (add_slot),
      .add_pos           (add_pos),
      .add_line          (add_line),
      .rblk_valid        (rblk_valid),
      .rblk_channel      (rblk_channel),
      .rblk_block        (rblk_block),
      .shortage          (shortage)
  );

  hfh_syn_power u_power (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .dec_valid (dec_valid),
      .dec_line  (dec_line),
      .dec_entry (dec_entry),
      .dec_placed(dec_placed),
      .dec_added (dec_added),
      .dec_slot  (dec_slot),
      .dec_pos   (dec_pos),
      .dec_epoch (dec_epoch),
      .dec_m     (dec_m),
      .dec_bm    (dec_bm),
      .res_valid (res_valid),
      .res_entry (res_entry),
      .res_placed(res_placed),
      .res_added (res_added),
      .res_slot  (res_slot),
      .res_pos   (res_pos),
      .res_powers(res_powers),
      .res_epoch (res_epoch)
  );

  // SLOTS
  wire [LINES-1:0] copy_valid;
  wire [LINES-1:0] copy_ready;
  wire [LINES*COPY_W-1:0] copy_data;
  wire row_done_valid;
  wire [HFH_SUS_ROW_W-1:0] row_done_row;
  wire row_done_stored;
  wire row_done_usable;
  wire [HFH_EV_CNT_W-1:0] ev_complete;
  wire ev_fast;
  wire ev_slow;

  hfh_syn_slots u_slots (
      .clk                (clk),
      .rst_n              (rst_n),
      .clear              (clear),
      .csr_fec_settle     (csr_fec_settle),
      .csr_block_timeout  (csr_block_timeout),
      .take_valid         (take_valid),
      .take_slot          (take_slot),
      .take_channel       (take_channel),
      .take_block         (take_block),
      .take_k             (take_k),
      .take_n             (take_n),
      .take_b             (take_b),
      .add_valid          (add_valid),
      .add_slot           (add_slot),
      .add_pos            (add_pos),
      .drop_valid         (drop_valid),
      .drop_slot          (drop_slot),
      .drop_pos           (drop_pos),
      .evt_valid          (evt_valid),
      .evt_slot           (evt_slot),
      .evt_pos            (evt_pos),
      .evt_resolve        (evt_resolve),
      .evt_bad            (evt_bad),
      .evt_entry          (evt_entry),
      .rblk_valid         (rblk_valid),
      .rblk_channel       (rblk_channel),
      .rblk_block         (rblk_block),
      .row_done_valid     (row_done_valid),
      .row_done_row       (row_done_row),
      .row_done_stored    (row_done_stored),
      .row_done_usable    (row_done_usable),
      .copy_valid         (copy_valid),
      .copy_ready         (copy_ready),
      .copy_data          (copy_data),
      .chan_clear_valid   (arb_chan_clear_valid),
      .chan_clear_channel (arb_chan_clear_channel),
      .fix_slot_done_valid(fix_slot_done_valid),
      .fix_slot_done_slot (fix_slot_done_slot),
      .slot_busy          (slot_busy),
      .slot_accum         (slot_accum),
      .slot_take          (slot_take),
      .slot_epoch         (slot_epoch),
      .slot_channel       (slot_channel),
      .slot_block         (slot_block),
      .slot_k             (slot_k),
      .slot_n             (slot_n),
      .slot_b             (slot_b),
      .pos_state          (pos_state),
      .syn_job_valid      (syn_job_valid),
      .syn_job_slot       (syn_job_slot),
      .syn_job_data       (syn_job_data),
      .syn_fix_skip       (syn_fix_skip),
      .syn_fail_valid     (syn_fail_valid),
      .syn_fail_channel   (syn_fail_channel),
      .fin_valid          (fin_valid),
      .fin_channel        (fin_channel),
      .fin_block          (fin_block),
      .sus_free_valid     (sus_free_valid),
      .sus_free_row       (sus_free_row),
      .fec_busy           (fec_busy),
      .ev_complete        (ev_complete),
      .ev_fast            (ev_fast),
      .ev_slow            (ev_slow)
  );

  // ACCUMULATION
  wire engine_add_valid;
  wire [1:0] engine_add_line;
  wire [SLOT_W-1:0] engine_add_slot;
  wire [POS_W-1:0] engine_add_pos;

  hfh_syn_engine u_engine (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (clear),
      .step_valid      (step_valid),
      .step_take       (step_take),
      .step_kind       (step_kind),
      .step_word       (step_word),
      .step_entry      (step_entry),
      .step_first      (step_first),
      .step_last       (step_last),
      .step_slot       (step_slot),
      .step_pos        (step_pos),
      .step_powers     (step_powers),
      .step_plen       (step_plen),
      .step_poff       (step_poff),
      .step_parity     (step_parity),
      .step_epoch      (step_epoch),
      .step_remaining  (step_remaining),
      .plan_valid      (plan_valid),
      .plan_entry      (plan_entry),
      .plan_running    (plan_running),
      .plan_complete   (plan_complete),
      .plan_room       (plan_room),
      .plan_left       (plan_left),
      .ring_data       (ring_data),
      .done_valid      (done_valid),
      .done_entry      (done_entry),
      .done_ok         (done_ok),
      .trailer_valid   (trailer_valid),
      .trailer_entry   (trailer_entry),
      .trailer_data    (trailer_data),
      .slot_accum      (slot_accum),
      .slot_epoch      (slot_epoch),
      .slot_take       (slot_take),
      .add_valid       (engine_add_valid),
      .add_line        (engine_add_line),
      .add_slot        (engine_add_slot),
      .add_pos         (engine_add_pos),
      .fix_syn_rd_valid(fix_syn_rd_valid),
      .fix_syn_rd_slot (fix_syn_rd_slot),
      .fix_syn_rd_word (fix_syn_rd_word),
      .syn_fix_rd_data (syn_fix_rd_data),
      .kes_syn_rd_valid(kes_syn_rd_valid),
      .kes_syn_rd_slot (kes_syn_rd_slot),
      .kes_syn_rd_word (kes_syn_rd_word),
      .syn_kes_rd_data (syn_kes_rd_data),
      .kes_syn_wr_valid(kes_syn_wr_valid),
      .kes_syn_wr_slot (kes_syn_wr_slot),
      .kes_syn_wr_word (kes_syn_wr_word),
      .kes_syn_wr_data (kes_syn_wr_data)
  );

  // SUSPECT ROWS
  hfh_syn_sus u_sus (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (clear),
      .copy_valid     (copy_valid),
      .copy_ready     (copy_ready),
      .copy_data      (copy_data),
      .ring_busy      (copy_busy),
      .ring_entry     (copy_entry),
      .ring_rd_valid  (copy_rd_valid),
      .ring_rd_t      (copy_rd_t),
      .ring_rd_grant  (copy_rd_grant),
      .ring_plen      (copy_plen),
      .ring_poff      (copy_poff),
      .ring_parity    (copy_parity),
      .ring_need      (copy_need),
      .ring_count     (copy_count),
      .ring_ended     (copy_ended),
      .ring_dead      (copy_dead),
      .ring_trailer   (copy_trailer),
      .ring_data      (ring_data),
      .release_valid  (release_valid),
      .release_entry  (release_entry),
      .row_done_valid (row_done_valid),
      .row_done_row   (row_done_row),
      .row_done_stored(row_done_stored),
      .row_done_usable(row_done_usable),
      .sus_wr_valid   (sus_wr_valid),
      .sus_wr_ready   (sus_wr_ready),
      .sus_wr_row     (sus_wr_row),
      .sus_wr_data    (sus_wr_data),
      .sus_wr_last    (sus_wr_last),
      .sus_done_valid (sus_done_valid),
      .sus_done_row   (sus_done_row),
      .sus_done_ok    (sus_done_ok)
  );

  // The placement and engine reports are read by hfh_syn_chk.
  wire unused_reports = ^{add_line, engine_add_valid, engine_add_line, engine_add_slot,
                          engine_add_pos};

  // COUNTER EVENTS
  reg [EVENTS_W-1:0] events;
  always @* begin
    events = {EVENTS_W{1'b0}};
    events[HFH_FX_EV_SLOT_SHORTAGE*HFH_EV_CNT_W+:HFH_EV_CNT_W] = {2'b00, shortage};
    events[HFH_FX_EV_BLOCKS_COMPLETE*HFH_EV_CNT_W+:HFH_EV_CNT_W] = ev_complete;
    events[HFH_FX_EV_BLOCKS_FAST*HFH_EV_CNT_W+:HFH_EV_CNT_W] = {2'b00, ev_fast};
    events[HFH_FX_EV_BLOCKS_SLOW*HFH_EV_CNT_W+:HFH_EV_CNT_W] = {2'b00, ev_slow};
  end
  assign syn_event = events;

endmodule
