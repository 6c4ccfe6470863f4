// Feed handler top level: receivers, arbiter, hold, message, FEC, gap and request units.

module hfh_top (
    clk,
    rst_n,
    s_a_tdata,
    s_a_tkeep,
    s_a_tlast,
    s_a_tuser,
    s_a_tvalid,
    s_a_tready,
    s_b_tdata,
    s_b_tkeep,
    s_b_tlast,
    s_b_tuser,
    s_b_tvalid,
    s_b_tready,
    s_r_tdata,
    s_r_tkeep,
    s_r_tlast,
    s_r_tuser,
    s_r_tvalid,
    s_r_tready,
    s_rec_tdata,
    s_rec_tkeep,
    s_rec_tlast,
    s_rec_tuser,
    s_rec_tvalid,
    s_rec_tready,
    m_msg_tdata,
    m_msg_tkeep,
    m_msg_tlast,
    m_msg_tid,
    m_msg_tuser,
    m_msg_tvalid,
    m_msg_tready,
    m_req_tdata,
    m_req_tkeep,
    m_req_tlast,
    m_req_tvalid,
    m_req_tready,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    prdata,
    pready,
    pslverr,
    irq
);

  `include "hfh_defs.vh"
  `include "hfh_regs.vh"

  localparam L = HFH_LINES;
  localparam FEC_W = 32;
  localparam ADDR_W = 32;
  localparam PORT_W = 16;
  localparam EV_W = HFH_AM_EV_N * HFH_EV_CNT_W;

  input wire clk;
  input wire rst_n;

  input wire [HFH_DATA_W-1:0] s_a_tdata;
  input wire [HFH_KEEP_W-1:0] s_a_tkeep;
  input wire s_a_tlast;
  input wire s_a_tuser;
  input wire s_a_tvalid;
  output wire s_a_tready;
  input wire [HFH_DATA_W-1:0] s_b_tdata;
  input wire [HFH_KEEP_W-1:0] s_b_tkeep;
  input wire s_b_tlast;
  input wire s_b_tuser;
  input wire s_b_tvalid;
  output wire s_b_tready;
  input wire [HFH_DATA_W-1:0] s_r_tdata;
  input wire [HFH_KEEP_W-1:0] s_r_tkeep;
  input wire s_r_tlast;
  input wire s_r_tuser;
  input wire s_r_tvalid;
  output wire s_r_tready;
  input wire [HFH_DATA_W-1:0] s_rec_tdata;
  input wire [HFH_KEEP_W-1:0] s_rec_tkeep;
  input wire s_rec_tlast;
  input wire s_rec_tuser;
  input wire s_rec_tvalid;
  output wire s_rec_tready;

  output wire [HFH_DATA_W-1:0] m_msg_tdata;
  output wire [HFH_KEEP_W-1:0] m_msg_tkeep;
  output wire m_msg_tlast;
  output wire [HFH_LANE_W-1:0] m_msg_tid;
  output wire [HFH_OUT_USER_W-1:0] m_msg_tuser;
  output wire m_msg_tvalid;
  input wire m_msg_tready;

  output wire [HFH_DATA_W-1:0] m_req_tdata;
  output wire [HFH_KEEP_W-1:0] m_req_tkeep;
  output wire m_req_tlast;
  output wire m_req_tvalid;
  input wire m_req_tready;

  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [15:0] paddr;
  input wire [31:0] pwdata;
  output wire [31:0] prdata;
  output wire pready;
  output wire pslverr;
  output wire irq;

  // RESET
  wire rst_sync_n;

  hfh_rst_sync u_rst_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(rst_sync_n)
  );

  // REGISTER FILE OUTPUTS
  wire csr_pready;
  wire csr_irq;
  wire csr_enable;
  wire csr_clear;
  wire csr_quiesce;
  wire [L*HFH_CHANNELS*ADDR_W-1:0] csr_tbl_addr;
  wire [L*HFH_CHANNELS*PORT_W-1:0] csr_tbl_port;
  wire [L*HFH_CHANNELS-1:0] csr_tbl_valid;
  wire [HFH_CHANNELS*HFH_PROF_IDX_W-1:0] csr_chan_prof;
  wire [HFH_CHANNELS-1:0] csr_chan_fec;
  wire [HFH_PROFILES*HFH_PROF_W-1:0] csr_prof;
  wire [HFH_TS_W-1:0] csr_time;
  wire csr_chan_rst_valid;
  wire [HFH_CH_W-1:0] csr_chan_rst_channel;
  wire [HFH_CH_W-1:0] csr_stat_channel;

  // SETTINGS OF THE GAP, FEC AND REQUEST UNITS
  wire csr_rec_unsolicited;
  wire [HFH_SKEW_WINDOW_W-1:0] csr_skew_window;
  wire [HFH_FEC_WAIT_W-1:0] csr_fec_wait;
  wire [HFH_GAP_TIMEOUT_W-1:0] csr_gap_timeout;
  wire [HFH_RETRY_LIMIT_W-1:0] csr_retry_limit;
  wire [HFH_REQ_RETRY_W-1:0] csr_req_retry;
  wire [HFH_REQ_RATE_W-1:0] csr_req_rate;
  wire [HFH_FEC_B_W-1:0] csr_fec_b;
  wire [HFH_FEC_SETTLE_W-1:0] csr_fec_settle;
  wire [HFH_BLOCK_TIMEOUT_W-1:0] csr_block_timeout;
  wire [HFH_HOLD_TIMEOUT_W-1:0] csr_hold_timeout;
  wire [HFH_MAC_W-1:0] csr_req_src_mac;
  wire [HFH_MAC_W-1:0] csr_req_dst_mac;
  wire [HFH_IP_ADDR_W-1:0] csr_req_src_addr;
  wire [HFH_UDP_PORT_W-1:0] csr_req_src_port;
  wire [HFH_PROFILES*HFH_IP_ADDR_W-1:0] csr_req_server_addr;
  wire [HFH_PROFILES*HFH_UDP_PORT_W-1:0] csr_req_server_port;

  // RECEIVER OUTPUTS
  wire [L-1:0] rx_beat_valid;
  wire [L*HFH_DATA_W-1:0] rx_beat_data;
  wire [L*HFH_KEEP_W-1:0] rx_beat_keep;
  wire [L-1:0] rx_beat_first;
  wire [L-1:0] rx_beat_last;
  wire [L-1:0] rx_hdr_valid;
  wire [L*HFH_KIND_W-1:0] rx_hdr_kind;
  wire [L*HFH_CH_W-1:0] rx_hdr_channel;
  wire [L*HFH_SESS_W-1:0] rx_hdr_session;
  wire [L*HFH_SEQ_W-1:0] rx_hdr_seq;
  wire [L*HFH_CNT_W-1:0] rx_hdr_count;
  wire [L*HFH_PLEN_W-1:0] rx_hdr_plen;
  wire [L*HFH_POFF_W-1:0] rx_hdr_poff;
  wire [L*HFH_TS_W-1:0] rx_hdr_time;
  wire [L*HFH_TAG_W-1:0] rx_hdr_tag;
  wire [L*FEC_W-1:0] rx_hdr_fec;
  wire [L-1:0] rx_fc_valid;
  wire [L-1:0] rx_fc_bad;
  wire [L*HFH_TAG_W-1:0] rx_fc_tag;
  wire [L*HFH_RX_EV_N-1:0] rx_event;

  // ARBITER OUTPUTS
  wire [L-1:0] arb_dec_valid;
  wire [L*HFH_ACT_W-1:0] arb_dec_action;
  wire [L*HFH_CH_W-1:0] arb_dec_channel;
  wire [L*HFH_SEQ_W-1:0] arb_dec_seq;
  wire [L*HFH_SKIP_W-1:0] arb_dec_skip;
  wire [L*HFH_CNT_W-1:0] arb_dec_count;
  wire [L*HFH_PLEN_W-1:0] arb_dec_plen;
  wire [L*HFH_POFF_W-1:0] arb_dec_poff;
  wire [L*HFH_MOFF_W-1:0] arb_dec_moff;
  wire [L*4-1:0] arb_dec_lenfmt;
  wire [L*4-1:0] arb_dec_seqw;
  wire [L*HFH_TS_W-1:0] arb_dec_time;
  wire [L*3-1:0] arb_dec_flags;
  wire [L-1:0] arb_dec_epoch;
  wire [L*HFH_HANDLE_W-1:0] arb_dec_handle;
  wire [L*HFH_HANDLE_W-1:0] arb_dec_winner;
  wire [L-1:0] arb_dec_first;
  wire [L-1:0] arb_chk_valid;
  wire [L-1:0] arb_chk_bad;
  wire [L*HFH_CH_W-1:0] arb_chk_channel;
  wire [L*HFH_SEQ_W-1:0] arb_chk_first;
  wire [L*HFH_SEQ_W-1:0] arb_chk_end;
  wire [L*HFH_TS_W-1:0] arb_chk_time;
  wire arb_chan_rst_busy;
  wire arb_chan_clear_valid;
  wire [HFH_CH_W-1:0] arb_chan_clear_channel;
  wire [HFH_SEQ_W-1:0] arb_stat_expect;
  wire [7:0] arb_stat_state;
  wire [EV_W-1:0] arb_event;
  wire [HFH_SOURCES-1:0] arb_res_valid;
  wire [HFH_SOURCES-1:0] arb_res_bad;
  wire [HFH_SOURCES*HFH_HANDLE_W-1:0] arb_res_handle;
  wire hold_cand_ready;
  wire arb_grant_valid;
  wire [HFH_ACT_W-1:0] arb_grant_action;
  wire [HFH_HANDLE_W-1:0] arb_grant_handle;
  wire [HFH_SEQ_W-1:0] arb_grant_seq;
  wire [HFH_SKIP_W-1:0] arb_grant_skip;
  wire [2:0] arb_grant_flags;
  wire [HFH_HANDLE_W-1:0] arb_grant_winner;
  wire [HFH_SEQ_W-1:0] arb_exp_value;
  wire [HFH_CHANNELS-1:0] arb_wake;

  // MESSAGE UNIT OUTPUTS
  wire msg_tvalid;
  wire [HFH_LANES-1:0] msg_done_valid;
  wire [HFH_LANES*HFH_CH_W-1:0] msg_done_channel;
  wire msg_idle;
  wire [EV_W-1:0] msg_event;
  wire msg_fix_ready;
  wire msg_hold_ready;
  wire [HFH_LANES-1:0] msg_admit_valid;
  wire [HFH_LANES-1:0] msg_admit_divert;
  wire [HFH_LANES*HFH_CNT_W-1:0] msg_admit_index;
  wire [HFH_LANES*HFH_CH_W-1:0] msg_admit_channel;
  wire [HFH_LANES-1:0] msg_admit_follow;

  // REQUEST UNIT OUTPUTS
  wire [HFH_CHANNELS-1:0] req_chan_open;
  wire [HFH_CH_W-1:0] sess_rd_channel;
  wire [HFH_SESS_W-1:0] sess_rd_session;
  wire [HFH_FX_EV_N*HFH_EV_CNT_W-1:0] arb_fx_event;
  wire req_idle;
  wire [HFH_FX_EV_N*HFH_EV_CNT_W-1:0] req_event;

  // GAP UNIT OUTPUTS
  wire gap_req_valid;
  wire gap_req_ready;
  wire [HFH_CH_W-1:0] gap_req_channel;
  wire [HFH_SEG_W-1:0] gap_req_slot;
  wire [HFH_SEQ_W-1:0] gap_req_first;
  wire [HFH_CNT_W-1:0] gap_req_count;
  wire gap_req_retry;
  wire gap_rel_valid;
  wire [HFH_CH_W-1:0] gap_rel_channel;
  wire [HFH_SEG_W-1:0] gap_rel_slot;
  wire [HFH_REL_W-1:0] gap_rel_reason;

  // HOLD UNIT OUTPUTS
  wire [HFH_SOURCES-1:0] hold_hdl_valid;
  wire [HFH_SOURCES*HFH_HANDLE_W-1:0] hold_hdl_handle;
  wire hold_cand_valid;
  wire hold_cand_release;
  wire [HFH_CH_W-1:0] hold_cand_channel;
  wire [HFH_HANDLE_W-1:0] hold_cand_handle;
  wire [HFH_SEQ_W-1:0] hold_cand_seq;
  wire [HFH_CNT_W-1:0] hold_cand_count;
  wire [HFH_CNT_W-1:0] hold_cand_index;
  wire hold_cand_good;
  wire hold_cand_start;
  wire hold_cand_recovered;
  wire [HFH_CH_W-1:0] hold_exp_channel;
  wire [HFH_CHANNELS-1:0] hold_chan_busy;
  wire hold_shadow_lost_valid;
  wire [HFH_HANDLE_W-1:0] hold_shadow_lost_handle;
  wire [HFH_CH_W-1:0] hold_shadow_lost_channel;
  wire hold_fix_ready;
  wire hold_beat_valid;
  wire [HFH_DATA_W-1:0] hold_beat_data;
  wire [HFH_KEEP_W-1:0] hold_beat_keep;
  wire hold_beat_first;
  wire hold_beat_last;
  wire hold_dec_valid;
  wire [HFH_ACT_W-1:0] hold_dec_action;
  wire [HFH_CH_W-1:0] hold_dec_channel;
  wire [HFH_SEQ_W-1:0] hold_dec_seq;
  wire [HFH_SKIP_W-1:0] hold_dec_skip;
  wire [HFH_CNT_W-1:0] hold_dec_count;
  wire [HFH_PLEN_W-1:0] hold_dec_plen;
  wire [HFH_POFF_W-1:0] hold_dec_poff;
  wire [HFH_MOFF_W-1:0] hold_dec_moff;
  wire [3:0] hold_dec_lenfmt;
  wire [3:0] hold_dec_seqw;
  wire [HFH_TS_W-1:0] hold_dec_time;
  wire [2:0] hold_dec_flags;
  wire hold_chk_valid;
  wire hold_chk_bad;
  wire [HFH_CH_W-1:0] hold_chk_channel;
  wire [HFH_SEQ_W-1:0] hold_chk_first;
  wire [HFH_SEQ_W-1:0] hold_chk_end;
  wire [HFH_TS_W-1:0] hold_chk_time;
  wire rng_valid;
  wire [HFH_RNG_W-1:0] rng_kind;
  wire [HFH_CH_W-1:0] rng_channel;
  wire [HFH_SEG_W-1:0] rng_slot;
  wire [HFH_SEQ_W-1:0] rng_first;
  wire [HFH_SEQ_W-1:0] rng_end;
  wire rng_force_valid;
  wire [HFH_CH_W-1:0] rng_force_channel;
  wire rng_force_keep;
  wire hold_drop_event;
  wire gap_rel_ready;
  wire sus_wr_ready;
  wire sus_done_valid;
  wire [HFH_SUS_ROW_W-1:0] sus_done_row;
  wire sus_done_ok;
  wire sus_rd_ready;
  wire sus_rsp_valid;
  wire [HFH_HOLD_WORD_W-1:0] sus_rsp_data;
  wire [HFH_FX_EV_N*HFH_EV_CNT_W-1:0] hold_event;

  // FEC UNIT OUTPUTS
  wire fix_hdr_valid;
  wire [HFH_KIND_W-1:0] fix_hdr_kind;
  wire [HFH_CH_W-1:0] fix_hdr_channel;
  wire [HFH_SESS_W-1:0] fix_hdr_session;
  wire [HFH_SEQ_W-1:0] fix_hdr_seq;
  wire [HFH_CNT_W-1:0] fix_hdr_count;
  wire [HFH_PLEN_W-1:0] fix_hdr_plen;
  wire [HFH_TS_W-1:0] fix_hdr_time;
  wire fix_beat_valid;
  wire [HFH_DATA_W-1:0] fix_beat_data;
  wire [HFH_KEEP_W-1:0] fix_beat_keep;
  wire fix_beat_first;
  wire fix_beat_last;
  wire sus_wr_valid;
  wire [HFH_SUS_ROW_W-1:0] sus_wr_row;
  wire [HFH_DATA_W-1:0] sus_wr_data;
  wire sus_wr_last;
  wire sus_free_valid;
  wire [HFH_SUS_ROW_W-1:0] sus_free_row;
  wire sus_rd_valid;
  wire [HFH_SUS_ROW_W-1:0] sus_rd_row;
  wire [HFH_SUS_WORD_IDX_W-1:0] sus_rd_word;
  wire [HFH_CHANNELS-1:0] fec_busy;
  wire fec_fail_valid;
  wire [HFH_CH_W-1:0] fec_fail_channel;
  wire [HFH_FX_EV_N*HFH_EV_CNT_W-1:0] fec_event;
  wire fec_idle;

  // FIFTH SOURCE
  // A rebuilt beat goes to the fix lane and to the hold unit's fix gatherer at once, so it
  // transfers only when both are ready. Neither ready depends on valid.
  wire fix_hdr_ready;
  wire fix_beat_ready = msg_fix_ready & hold_fix_ready;
  wire fix_dec_valid;
  wire [HFH_ACT_W-1:0] fix_dec_action;
  wire [HFH_HANDLE_W-1:0] fix_dec_handle;
  wire [HFH_HANDLE_W-1:0] fix_dec_winner;
  wire [HFH_CH_W-1:0] fix_dec_channel;
  wire [HFH_SEQ_W-1:0] fix_dec_seq;
  wire [HFH_SKIP_W-1:0] fix_dec_skip;
  wire [HFH_CNT_W-1:0] fix_dec_count;
  wire [HFH_PLEN_W-1:0] fix_dec_plen;
  wire [HFH_POFF_W-1:0] fix_dec_poff;
  wire [HFH_MOFF_W-1:0] fix_dec_moff;
  wire [3:0] fix_dec_lenfmt;
  wire [3:0] fix_dec_seqw;
  wire [HFH_TS_W-1:0] fix_dec_time;
  wire [2:0] fix_dec_flags;
  wire fix_chk_valid;
  wire fix_chk_bad;
  wire [HFH_CH_W-1:0] fix_chk_channel;
  wire [HFH_SEQ_W-1:0] fix_chk_first;
  wire [HFH_SEQ_W-1:0] fix_chk_end;
  wire [HFH_TS_W-1:0] fix_chk_time;

  // COUNTER EVENTS AND HOLD STATUS
  wire [HFH_FX_EV_N*HFH_EV_CNT_W-1:0] fx_event;
  wire [HFH_HOLD_FREE_W-1:0] hold_free_words;

  // RECEIVERS
  wire [L*HFH_DATA_W-1:0] s_tdata = {s_rec_tdata, s_r_tdata, s_b_tdata, s_a_tdata};
  wire [L*HFH_KEEP_W-1:0] s_tkeep = {s_rec_tkeep, s_r_tkeep, s_b_tkeep, s_a_tkeep};
  wire [L-1:0] s_tlast = {s_rec_tlast, s_r_tlast, s_b_tlast, s_a_tlast};
  wire [L-1:0] s_tuser = {s_rec_tuser, s_r_tuser, s_b_tuser, s_a_tuser};
  wire [L-1:0] s_tvalid = {s_rec_tvalid, s_r_tvalid, s_b_tvalid, s_a_tvalid};
  wire [L-1:0] s_tready;
  wire [L-1:0] rx_settled;

  // Handshake outputs are gated with the synchronized reset, so they are low from the
  // moment rst_n falls. A flop whose reset is already low at power-up would otherwise
  // hold its initial value until the first clock edge.
  assign s_a_tready   = s_tready[HFH_LINE_A] & rst_sync_n;
  assign s_b_tready   = s_tready[HFH_LINE_B] & rst_sync_n;
  assign s_r_tready   = s_tready[HFH_LINE_R] & rst_sync_n;
  assign s_rec_tready = s_tready[HFH_LINE_REC] & rst_sync_n;

  genvar line;
  generate
    for (line = 0; line < L; line = line + 1) begin : g_rx
      hfh_rx #(
          .LINE (line),
          .RADIO(line == HFH_LINE_R)
      ) u_rx (
          .clk           (clk),
          .rst_n         (rst_sync_n),
          .clear         (csr_clear),
          .quiesce       (csr_quiesce),
          .enable        (csr_enable),
          .s_tdata       (s_tdata[line*HFH_DATA_W+:HFH_DATA_W]),
          .s_tkeep       (s_tkeep[line*HFH_KEEP_W+:HFH_KEEP_W]),
          .s_tlast       (s_tlast[line]),
          .s_tuser       (s_tuser[line]),
          .s_tvalid      (s_tvalid[line]),
          .s_tready      (s_tready[line]),
          .tbl_addr      (csr_tbl_addr[line*HFH_CHANNELS*ADDR_W+:HFH_CHANNELS*ADDR_W]),
          .tbl_port      (csr_tbl_port[line*HFH_CHANNELS*PORT_W+:HFH_CHANNELS*PORT_W]),
          .tbl_valid     (csr_tbl_valid[line*HFH_CHANNELS+:HFH_CHANNELS]),
          .chan_prof     (csr_chan_prof),
          .prof          (csr_prof),
          .time_now      (csr_time),
          .rx_beat_valid (rx_beat_valid[line]),
          .rx_beat_data  (rx_beat_data[line*HFH_DATA_W+:HFH_DATA_W]),
          .rx_beat_keep  (rx_beat_keep[line*HFH_KEEP_W+:HFH_KEEP_W]),
          .rx_beat_first (rx_beat_first[line]),
          .rx_beat_last  (rx_beat_last[line]),
          .rx_hdr_valid  (rx_hdr_valid[line]),
          .rx_hdr_kind   (rx_hdr_kind[line*HFH_KIND_W+:HFH_KIND_W]),
          .rx_hdr_channel(rx_hdr_channel[line*HFH_CH_W+:HFH_CH_W]),
          .rx_hdr_session(rx_hdr_session[line*HFH_SESS_W+:HFH_SESS_W]),
          .rx_hdr_seq    (rx_hdr_seq[line*HFH_SEQ_W+:HFH_SEQ_W]),
          .rx_hdr_count  (rx_hdr_count[line*HFH_CNT_W+:HFH_CNT_W]),
          .rx_hdr_plen   (rx_hdr_plen[line*HFH_PLEN_W+:HFH_PLEN_W]),
          .rx_hdr_poff   (rx_hdr_poff[line*HFH_POFF_W+:HFH_POFF_W]),
          .rx_hdr_time   (rx_hdr_time[line*HFH_TS_W+:HFH_TS_W]),
          .rx_hdr_tag    (rx_hdr_tag[line*HFH_TAG_W+:HFH_TAG_W]),
          .rx_hdr_fec    (rx_hdr_fec[line*FEC_W+:FEC_W]),
          .rx_fc_valid   (rx_fc_valid[line]),
          .rx_fc_bad     (rx_fc_bad[line]),
          .rx_fc_tag     (rx_fc_tag[line*HFH_TAG_W+:HFH_TAG_W]),
          .rx_event      (rx_event[line*HFH_RX_EV_N+:HFH_RX_EV_N]),
          .rx_settled    (rx_settled[line])
      );
    end
  endgenerate

  // ARBITER
  hfh_arb u_arb (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .clear                  (csr_clear),
      .quiesce                (csr_quiesce),
      .rx_hdr_valid           (rx_hdr_valid),
      .rx_hdr_kind            (rx_hdr_kind),
      .rx_hdr_channel         (rx_hdr_channel),
      .rx_hdr_session         (rx_hdr_session),
      .rx_hdr_seq             (rx_hdr_seq),
      .rx_hdr_count           (rx_hdr_count),
      .rx_hdr_plen            (rx_hdr_plen),
      .rx_hdr_poff            (rx_hdr_poff),
      .rx_hdr_time            (rx_hdr_time),
      .rx_hdr_tag             (rx_hdr_tag),
      .rx_hdr_fec             (rx_hdr_fec),
      .rx_fc_valid            (rx_fc_valid),
      .rx_fc_bad              (rx_fc_bad),
      .rx_fc_tag              (rx_fc_tag),
      .chan_prof              (csr_chan_prof),
      .prof                   (csr_prof),
      .arb_dec_valid          (arb_dec_valid),
      .arb_dec_action         (arb_dec_action),
      .arb_dec_channel        (arb_dec_channel),
      .arb_dec_seq            (arb_dec_seq),
      .arb_dec_skip           (arb_dec_skip),
      .arb_dec_count          (arb_dec_count),
      .arb_dec_plen           (arb_dec_plen),
      .arb_dec_poff           (arb_dec_poff),
      .arb_dec_moff           (arb_dec_moff),
      .arb_dec_lenfmt         (arb_dec_lenfmt),
      .arb_dec_seqw           (arb_dec_seqw),
      .arb_dec_time           (arb_dec_time),
      .arb_dec_flags          (arb_dec_flags),
      .arb_dec_epoch          (arb_dec_epoch),
      .arb_dec_handle         (arb_dec_handle),
      .arb_dec_winner         (arb_dec_winner),
      .arb_dec_first          (arb_dec_first),
      .arb_chk_valid          (arb_chk_valid),
      .arb_chk_bad            (arb_chk_bad),
      .arb_chk_channel        (arb_chk_channel),
      .arb_chk_first          (arb_chk_first),
      .arb_chk_end            (arb_chk_end),
      .arb_chk_time           (arb_chk_time),
      .msg_done_valid         (msg_done_valid),
      .msg_done_channel       (msg_done_channel),
      .chan_rst_valid         (csr_chan_rst_valid),
      .chan_rst_channel       (csr_chan_rst_channel),
      .chan_rst_busy          (arb_chan_rst_busy),
      .arb_chan_clear_valid   (arb_chan_clear_valid),
      .arb_chan_clear_channel (arb_chan_clear_channel),
      .stat_channel           (csr_stat_channel),
      .stat_expect            (arb_stat_expect),
      .stat_state             (arb_stat_state),
      .arb_event              (arb_event),
      .req_chan_open          (req_chan_open),
      .rec_unsolicited        (csr_rec_unsolicited),
      .sess_rd_channel        (sess_rd_channel),
      .sess_rd_session        (sess_rd_session),
      .arb_fx_event           (arb_fx_event),
      .fix_hdr_valid          (fix_hdr_valid),
      .fix_hdr_ready          (fix_hdr_ready),
      .fix_hdr_kind           (fix_hdr_kind),
      .fix_hdr_channel        (fix_hdr_channel),
      .fix_hdr_session        (fix_hdr_session),
      .fix_hdr_seq            (fix_hdr_seq),
      .fix_hdr_count          (fix_hdr_count),
      .fix_hdr_plen           (fix_hdr_plen),
      .fix_hdr_time           (fix_hdr_time),
      .fix_dec_valid          (fix_dec_valid),
      .fix_dec_action         (fix_dec_action),
      .fix_dec_handle         (fix_dec_handle),
      .fix_dec_winner         (fix_dec_winner),
      .fix_dec_channel        (fix_dec_channel),
      .fix_dec_seq            (fix_dec_seq),
      .fix_dec_skip           (fix_dec_skip),
      .fix_dec_count          (fix_dec_count),
      .fix_dec_plen           (fix_dec_plen),
      .fix_dec_poff           (fix_dec_poff),
      .fix_dec_moff           (fix_dec_moff),
      .fix_dec_lenfmt         (fix_dec_lenfmt),
      .fix_dec_seqw           (fix_dec_seqw),
      .fix_dec_time           (fix_dec_time),
      .fix_dec_flags          (fix_dec_flags),
      .fix_chk_valid          (fix_chk_valid),
      .fix_chk_bad            (fix_chk_bad),
      .fix_chk_channel        (fix_chk_channel),
      .fix_chk_first          (fix_chk_first),
      .fix_chk_end            (fix_chk_end),
      .fix_chk_time           (fix_chk_time),
      .hold_hdl_valid         (hold_hdl_valid),
      .hold_hdl_handle        (hold_hdl_handle),
      .arb_res_valid          (arb_res_valid),
      .arb_res_bad            (arb_res_bad),
      .arb_res_handle         (arb_res_handle),
      .hold_cand_valid        (hold_cand_valid),
      .hold_cand_ready        (hold_cand_ready),
      .hold_cand_release      (hold_cand_release),
      .hold_cand_channel      (hold_cand_channel),
      .hold_cand_handle       (hold_cand_handle),
      .hold_cand_seq          (hold_cand_seq),
      .hold_cand_count        (hold_cand_count),
      .hold_cand_index        (hold_cand_index),
      .hold_cand_good         (hold_cand_good),
      .hold_cand_start        (hold_cand_start),
      .hold_cand_recovered    (hold_cand_recovered),
      .arb_grant_valid        (arb_grant_valid),
      .arb_grant_action       (arb_grant_action),
      .arb_grant_handle       (arb_grant_handle),
      .arb_grant_seq          (arb_grant_seq),
      .arb_grant_skip         (arb_grant_skip),
      .arb_grant_flags        (arb_grant_flags),
      .arb_grant_winner       (arb_grant_winner),
      .hold_exp_channel       (hold_exp_channel),
      .arb_exp_value          (arb_exp_value),
      .arb_wake               (arb_wake),
      .hold_chan_busy         (hold_chan_busy),
      .msg_admit_valid        (msg_admit_valid),
      .msg_admit_divert       (msg_admit_divert),
      .msg_admit_index        (msg_admit_index),
      .msg_admit_channel      (msg_admit_channel),
      .msg_admit_follow       (msg_admit_follow),
      .hold_shadow_lost_valid (hold_shadow_lost_valid),
      .hold_shadow_lost_handle(hold_shadow_lost_handle),
      .hold_shadow_lost_channel(hold_shadow_lost_channel)
  );

  // MESSAGE UNIT
  hfh_msg u_msg (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .clear                 (csr_clear),
      .quiesce               (csr_quiesce),
      .rx_beat_valid         (rx_beat_valid),
      .rx_beat_data          (rx_beat_data),
      .rx_beat_keep          (rx_beat_keep),
      .rx_beat_first         (rx_beat_first),
      .rx_beat_last          (rx_beat_last),
      .arb_dec_valid         (arb_dec_valid),
      .arb_dec_action        (arb_dec_action),
      .arb_dec_channel       (arb_dec_channel),
      .arb_dec_seq           (arb_dec_seq),
      .arb_dec_skip          (arb_dec_skip),
      .arb_dec_count         (arb_dec_count),
      .arb_dec_plen          (arb_dec_plen),
      .arb_dec_poff          (arb_dec_poff),
      .arb_dec_moff          (arb_dec_moff),
      .arb_dec_lenfmt        (arb_dec_lenfmt),
      .arb_dec_seqw          (arb_dec_seqw),
      .arb_dec_time          (arb_dec_time),
      .arb_dec_flags         (arb_dec_flags),
      .arb_dec_epoch         (arb_dec_epoch),
      .arb_chk_valid         (arb_chk_valid),
      .arb_chk_bad           (arb_chk_bad),
      .arb_chk_channel       (arb_chk_channel),
      .arb_chk_first         (arb_chk_first),
      .arb_chk_end           (arb_chk_end),
      .arb_chk_time          (arb_chk_time),
      .arb_chan_clear_valid  (arb_chan_clear_valid),
      .arb_chan_clear_channel(arb_chan_clear_channel),
      .fix_beat_valid        (fix_beat_valid & hold_fix_ready),
      .fix_beat_ready        (msg_fix_ready),
      .fix_beat_data         (fix_beat_data),
      .fix_beat_keep         (fix_beat_keep),
      .fix_beat_first        (fix_beat_first),
      .fix_beat_last         (fix_beat_last),
      .fix_dec_valid         (fix_dec_valid),
      .fix_dec_action        (fix_dec_action),
      .fix_dec_channel       (fix_dec_channel),
      .fix_dec_seq           (fix_dec_seq),
      .fix_dec_skip          (fix_dec_skip),
      .fix_dec_count         (fix_dec_count),
      .fix_dec_plen          (fix_dec_plen),
      .fix_dec_poff          (fix_dec_poff),
      .fix_dec_moff          (fix_dec_moff),
      .fix_dec_lenfmt        (fix_dec_lenfmt),
      .fix_dec_seqw          (fix_dec_seqw),
      .fix_dec_time          (fix_dec_time),
      .fix_dec_flags         (fix_dec_flags),
      .fix_chk_valid         (fix_chk_valid),
      .fix_chk_bad           (fix_chk_bad),
      .fix_chk_channel       (fix_chk_channel),
      .fix_chk_first         (fix_chk_first),
      .fix_chk_end           (fix_chk_end),
      .fix_chk_time          (fix_chk_time),
      .hold_beat_valid       (hold_beat_valid),
      .hold_beat_ready       (msg_hold_ready),
      .hold_beat_data        (hold_beat_data),
      .hold_beat_keep        (hold_beat_keep),
      .hold_beat_first       (hold_beat_first),
      .hold_beat_last        (hold_beat_last),
      .hold_dec_valid        (hold_dec_valid),
      .hold_dec_action       (hold_dec_action),
      .hold_dec_channel      (hold_dec_channel),
      .hold_dec_seq          (hold_dec_seq),
      .hold_dec_skip         (hold_dec_skip),
      .hold_dec_count        (hold_dec_count),
      .hold_dec_plen         (hold_dec_plen),
      .hold_dec_poff         (hold_dec_poff),
      .hold_dec_moff         (hold_dec_moff),
      .hold_dec_lenfmt       (hold_dec_lenfmt),
      .hold_dec_seqw         (hold_dec_seqw),
      .hold_dec_time         (hold_dec_time),
      .hold_dec_flags        (hold_dec_flags),
      .hold_chk_valid        (hold_chk_valid),
      .hold_chk_bad          (hold_chk_bad),
      .hold_chk_channel      (hold_chk_channel),
      .hold_chk_first        (hold_chk_first),
      .hold_chk_end          (hold_chk_end),
      .hold_chk_time         (hold_chk_time),
      .m_tdata               (m_msg_tdata),
      .m_tkeep               (m_msg_tkeep),
      .m_tlast               (m_msg_tlast),
      .m_tid                 (m_msg_tid),
      .m_tuser               (m_msg_tuser),
      .m_tvalid              (msg_tvalid),
      .m_tready              (m_msg_tready),
      .msg_done_valid        (msg_done_valid),
      .msg_done_channel      (msg_done_channel),
      .msg_idle              (msg_idle),
      .msg_event             (msg_event),
      .msg_admit_valid       (msg_admit_valid),
      .msg_admit_divert      (msg_admit_divert),
      .msg_admit_index       (msg_admit_index),
      .msg_admit_channel     (msg_admit_channel),
      .msg_admit_follow      (msg_admit_follow)
  );

  // REGISTER FILE
  // The arbiter and the message unit raise disjoint events, so OR merges them. A packet
  // the hold store could not keep counts HOLD_DROP too, and the arbiter may count one in
  // the same cycle, so that field is added, as is a packet hold dropped beside a parked
  // fifth-segment run.
  wire [HFH_EV_CNT_W-1:0] hold_drop_count =
      arb_event[HFH_AM_EV_HOLD_DROP*HFH_EV_CNT_W+:HFH_EV_CNT_W] +
      hold_event[HFH_FX_EV_HOLD_OVERFLOW*HFH_EV_CNT_W+:HFH_EV_CNT_W] +
      {{(HFH_EV_CNT_W - 1) {1'b0}}, hold_drop_event};
  reg [EV_W-1:0] am_event;

  always @* begin
    am_event = arb_event | msg_event;
    am_event[HFH_AM_EV_HOLD_DROP*HFH_EV_CNT_W+:HFH_EV_CNT_W] = hold_drop_count;
  end

  hfh_csr u_csr (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .psel                (psel),
      .penable             (penable),
      .pwrite              (pwrite),
      .paddr               (paddr),
      .pwdata              (pwdata),
      .prdata              (prdata),
      .pready              (csr_pready),
      .pslverr             (pslverr),
      .irq                 (csr_irq),
      .csr_enable          (csr_enable),
      .csr_clear           (csr_clear),
      .csr_quiesce         (csr_quiesce),
      .csr_tbl_addr        (csr_tbl_addr),
      .csr_tbl_port        (csr_tbl_port),
      .csr_tbl_valid       (csr_tbl_valid),
      .csr_chan_prof       (csr_chan_prof),
      .csr_chan_fec        (csr_chan_fec),
      .csr_prof            (csr_prof),
      .csr_time            (csr_time),
      .csr_chan_rst_valid  (csr_chan_rst_valid),
      .csr_chan_rst_channel(csr_chan_rst_channel),
      .csr_stat_channel    (csr_stat_channel),
      .csr_rec_unsolicited (csr_rec_unsolicited),
      .csr_skew_window     (csr_skew_window),
      .csr_fec_wait        (csr_fec_wait),
      .csr_gap_timeout     (csr_gap_timeout),
      .csr_retry_limit     (csr_retry_limit),
      .csr_req_retry       (csr_req_retry),
      .csr_req_rate        (csr_req_rate),
      .csr_fec_b           (csr_fec_b),
      .csr_fec_settle      (csr_fec_settle),
      .csr_block_timeout   (csr_block_timeout),
      .csr_hold_timeout    (csr_hold_timeout),
      .csr_req_src_mac     (csr_req_src_mac),
      .csr_req_dst_mac     (csr_req_dst_mac),
      .csr_req_src_addr    (csr_req_src_addr),
      .csr_req_src_port    (csr_req_src_port),
      .csr_req_server_addr (csr_req_server_addr),
      .csr_req_server_port (csr_req_server_port),
      .arb_chan_rst_busy   (arb_chan_rst_busy),
      .arb_stat_expect     (arb_stat_expect),
      .arb_stat_state      (arb_stat_state),
      .rx_event            (rx_event),
      .am_event            (am_event),
      .fx_event            (fx_event),
      .hold_free_words     (hold_free_words),
      .rx_hdr_valid        (rx_hdr_valid),
      .rx_hdr_channel      (rx_hdr_channel),
      .msg_idle            (msg_idle & (&rx_settled)),
      .req_idle            (req_idle & fec_idle)
  );

  assign m_msg_tvalid = msg_tvalid & rst_sync_n;

  // FEC, HOLD, GAP AND REQUEST EVENTS
  // The units raise disjoint events, so OR merges them.
  assign fx_event     = arb_fx_event | req_event | fec_event | hold_event;
  assign pready       = csr_pready & rst_sync_n;
  assign irq          = csr_irq & rst_sync_n;

  // HOLD UNIT
  hfh_hold u_hold (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .clear                  (csr_clear),
      .src_beat_valid         ({fix_beat_valid & msg_fix_ready, rx_beat_valid}),
      .src_beat_data          ({fix_beat_data, rx_beat_data}),
      .src_beat_keep          ({fix_beat_keep, rx_beat_keep}),
      .src_beat_first         ({fix_beat_first, rx_beat_first}),
      .src_beat_last          ({fix_beat_last, rx_beat_last}),
      .fix_beat_ready         (hold_fix_ready),
      .arb_dec_valid          (arb_dec_valid),
      .arb_dec_action         (arb_dec_action),
      .arb_dec_handle         (arb_dec_handle),
      .arb_dec_channel        (arb_dec_channel),
      .arb_dec_seq            (arb_dec_seq),
      .arb_dec_skip           (arb_dec_skip),
      .arb_dec_count          (arb_dec_count),
      .arb_dec_plen           (arb_dec_plen),
      .arb_dec_poff           (arb_dec_poff),
      .arb_dec_moff           (arb_dec_moff),
      .arb_dec_lenfmt         (arb_dec_lenfmt),
      .arb_dec_seqw           (arb_dec_seqw),
      .arb_dec_time           (arb_dec_time),
      .arb_dec_flags          (arb_dec_flags),
      .arb_dec_winner         (arb_dec_winner),
      .arb_dec_first          (arb_dec_first),
      .fix_dec_valid          (fix_dec_valid),
      .fix_dec_action         (fix_dec_action),
      .fix_dec_handle         (fix_dec_handle),
      .fix_dec_channel        (fix_dec_channel),
      .fix_dec_seq            (fix_dec_seq),
      .fix_dec_skip           (fix_dec_skip),
      .fix_dec_count          (fix_dec_count),
      .fix_dec_plen           (fix_dec_plen),
      .fix_dec_poff           (fix_dec_poff),
      .fix_dec_moff           (fix_dec_moff),
      .fix_dec_lenfmt         (fix_dec_lenfmt),
      .fix_dec_seqw           (fix_dec_seqw),
      .fix_dec_time           (fix_dec_time),
      .fix_dec_flags          (fix_dec_flags),
      .fix_dec_winner         (fix_dec_winner),
      .arb_res_valid          (arb_res_valid),
      .arb_res_bad            (arb_res_bad),
      .arb_res_handle         (arb_res_handle),
      .hold_hdl_valid         (hold_hdl_valid),
      .hold_hdl_handle        (hold_hdl_handle),
      .hold_cand_valid        (hold_cand_valid),
      .hold_cand_ready        (hold_cand_ready),
      .hold_cand_release      (hold_cand_release),
      .hold_cand_channel      (hold_cand_channel),
      .hold_cand_handle       (hold_cand_handle),
      .hold_cand_seq          (hold_cand_seq),
      .hold_cand_count        (hold_cand_count),
      .hold_cand_index        (hold_cand_index),
      .hold_cand_good         (hold_cand_good),
      .hold_cand_start        (hold_cand_start),
      .hold_cand_recovered    (hold_cand_recovered),
      .arb_grant_valid        (arb_grant_valid),
      .arb_grant_action       (arb_grant_action),
      .arb_grant_handle       (arb_grant_handle),
      .arb_grant_seq          (arb_grant_seq),
      .arb_grant_skip         (arb_grant_skip),
      .arb_grant_flags        (arb_grant_flags),
      .arb_grant_winner       (arb_grant_winner),
      .hold_exp_channel       (hold_exp_channel),
      .arb_exp_value          (arb_exp_value),
      .arb_wake               (arb_wake),
      .arb_chan_clear_valid   (arb_chan_clear_valid),
      .arb_chan_clear_channel (arb_chan_clear_channel),
      .hold_chan_busy         (hold_chan_busy),
      .hold_shadow_lost_valid (hold_shadow_lost_valid),
      .hold_shadow_lost_handle(hold_shadow_lost_handle),
      .hold_shadow_lost_channel(hold_shadow_lost_channel),
      .msg_admit_valid        (msg_admit_valid),
      .msg_admit_divert       (msg_admit_divert),
      .msg_admit_index        (msg_admit_index),
      .msg_admit_channel      (msg_admit_channel),
      .hold_beat_valid        (hold_beat_valid),
      .hold_beat_ready        (msg_hold_ready),
      .hold_beat_data         (hold_beat_data),
      .hold_beat_keep         (hold_beat_keep),
      .hold_beat_first        (hold_beat_first),
      .hold_beat_last         (hold_beat_last),
      .hold_dec_valid         (hold_dec_valid),
      .hold_dec_action        (hold_dec_action),
      .hold_dec_channel       (hold_dec_channel),
      .hold_dec_seq           (hold_dec_seq),
      .hold_dec_skip          (hold_dec_skip),
      .hold_dec_count         (hold_dec_count),
      .hold_dec_plen          (hold_dec_plen),
      .hold_dec_poff          (hold_dec_poff),
      .hold_dec_moff          (hold_dec_moff),
      .hold_dec_lenfmt        (hold_dec_lenfmt),
      .hold_dec_seqw          (hold_dec_seqw),
      .hold_dec_time          (hold_dec_time),
      .hold_dec_flags         (hold_dec_flags),
      .hold_chk_valid         (hold_chk_valid),
      .hold_chk_bad           (hold_chk_bad),
      .hold_chk_channel       (hold_chk_channel),
      .hold_chk_first         (hold_chk_first),
      .hold_chk_end           (hold_chk_end),
      .hold_chk_time          (hold_chk_time),
      .sus_wr_valid           (sus_wr_valid),
      .sus_wr_ready           (sus_wr_ready),
      .sus_wr_row             (sus_wr_row),
      .sus_wr_data            (sus_wr_data),
      .sus_wr_last            (sus_wr_last),
      .sus_done_valid         (sus_done_valid),
      .sus_done_row           (sus_done_row),
      .sus_done_ok            (sus_done_ok),
      .sus_free_valid         (sus_free_valid),
      .sus_free_row           (sus_free_row),
      .sus_rd_valid           (sus_rd_valid),
      .sus_rd_ready           (sus_rd_ready),
      .sus_rd_row             (sus_rd_row),
      .sus_rd_word            (sus_rd_word),
      .sus_rsp_valid          (sus_rsp_valid),
      .sus_rsp_data           (sus_rsp_data),
      .hold_free_words        (hold_free_words),
      .rng_valid              (rng_valid),
      .rng_kind               (rng_kind),
      .rng_channel            (rng_channel),
      .rng_slot               (rng_slot),
      .rng_first              (rng_first),
      .rng_end                (rng_end),
      .rng_force_valid        (rng_force_valid),
      .rng_force_channel      (rng_force_channel),
      .rng_force_keep         (rng_force_keep),
      .gap_rel_valid          (gap_rel_valid),
      .gap_rel_ready          (gap_rel_ready),
      .gap_rel_channel        (gap_rel_channel),
      .gap_rel_slot           (gap_rel_slot),
      .gap_rel_reason         (gap_rel_reason),
      .hold_event             (hold_event),
      .hold_drop_event        (hold_drop_event)
  );

  // GAP UNIT
  hfh_gap u_gap (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .clear            (csr_clear),
      .rng_valid        (rng_valid),
      .rng_kind         (rng_kind),
      .rng_channel      (rng_channel),
      .rng_slot         (rng_slot),
      .rng_first        (rng_first),
      .rng_end          (rng_end),
      .rng_force_valid  (rng_force_valid),
      .rng_force_channel(rng_force_channel),
      .rng_force_keep   (rng_force_keep),
      .fec_busy         (fec_busy),
      .fec_fail_valid   (fec_fail_valid),
      .fec_fail_channel (fec_fail_channel),
      .gap_req_valid    (gap_req_valid),
      .gap_req_ready    (gap_req_ready),
      .gap_req_channel  (gap_req_channel),
      .gap_req_slot     (gap_req_slot),
      .gap_req_first    (gap_req_first),
      .gap_req_count    (gap_req_count),
      .gap_req_retry    (gap_req_retry),
      .gap_rel_valid    (gap_rel_valid),
      .gap_rel_ready    (gap_rel_ready),
      .gap_rel_channel  (gap_rel_channel),
      .gap_rel_slot     (gap_rel_slot),
      .gap_rel_reason   (gap_rel_reason),
      .csr_chan_fec     (csr_chan_fec),
      .csr_chan_prof    (csr_chan_prof),
      .csr_prof         (csr_prof),
      .csr_skew_window  (csr_skew_window),
      .csr_fec_wait     (csr_fec_wait),
      .csr_gap_timeout  (csr_gap_timeout),
      .csr_retry_limit  (csr_retry_limit),
      .csr_req_retry    (csr_req_retry),
      .csr_hold_timeout (csr_hold_timeout)
  );

  // REQUEST UNIT
  wire req_tvalid;

  hfh_req u_req (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .clear              (csr_clear),
      .quiesce            (csr_quiesce),
      .gap_req_valid      (gap_req_valid),
      .gap_req_ready      (gap_req_ready),
      .gap_req_channel    (gap_req_channel),
      .gap_req_slot       (gap_req_slot),
      .gap_req_first      (gap_req_first),
      .gap_req_count      (gap_req_count),
      .gap_req_retry      (gap_req_retry),
      .rng_valid          (rng_valid),
      .rng_kind           (rng_kind),
      .rng_channel        (rng_channel),
      .rng_slot           (rng_slot),
      .chan_rst_valid     (csr_chan_rst_valid),
      .chan_rst_channel   (csr_chan_rst_channel),
      .chan_clear_valid   (arb_chan_clear_valid),
      .chan_clear_channel (arb_chan_clear_channel),
      .sess_rd_channel    (sess_rd_channel),
      .sess_rd_session    (sess_rd_session),
      .rec_hdr_valid      (rx_hdr_valid[HFH_LINE_REC]),
      .rec_hdr_kind       (rx_hdr_kind[HFH_LINE_REC*HFH_KIND_W+:HFH_KIND_W]),
      .rec_hdr_channel    (rx_hdr_channel[HFH_LINE_REC*HFH_CH_W+:HFH_CH_W]),
      .rec_dec_valid      (arb_dec_valid[HFH_LINE_REC]),
      .rec_dec_action     (arb_dec_action[HFH_LINE_REC*HFH_ACT_W+:HFH_ACT_W]),
      .req_chan_open      (req_chan_open),
      .m_req_tdata        (m_req_tdata),
      .m_req_tkeep        (m_req_tkeep),
      .m_req_tlast        (m_req_tlast),
      .m_req_tvalid       (req_tvalid),
      .m_req_tready       (m_req_tready),
      .req_idle           (req_idle),
      .req_event          (req_event),
      .csr_chan_prof      (csr_chan_prof),
      .csr_req_src_mac    (csr_req_src_mac),
      .csr_req_dst_mac    (csr_req_dst_mac),
      .csr_req_src_addr   (csr_req_src_addr),
      .csr_req_src_port   (csr_req_src_port),
      .csr_req_server_addr(csr_req_server_addr),
      .csr_req_server_port(csr_req_server_port),
      .csr_req_rate       (csr_req_rate),
      .csr_req_retry      (csr_req_retry)
  );

  assign m_req_tvalid = req_tvalid & rst_sync_n;

  // FEC UNITS
  hfh_fec u_fec (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .clear                 (csr_clear),
      .quiesce               (csr_quiesce),
      .rx_beat_valid         (rx_beat_valid),
      .rx_beat_data          (rx_beat_data),
      .rx_beat_keep          (rx_beat_keep),
      .rx_beat_first         (rx_beat_first),
      .rx_beat_last          (rx_beat_last),
      .rx_hdr_valid          (rx_hdr_valid),
      .rx_hdr_kind           (rx_hdr_kind),
      .rx_hdr_channel        (rx_hdr_channel),
      .rx_hdr_session        (rx_hdr_session),
      .rx_hdr_seq            (rx_hdr_seq),
      .rx_hdr_count          (rx_hdr_count),
      .rx_hdr_plen           (rx_hdr_plen),
      .rx_hdr_poff           (rx_hdr_poff),
      .rx_hdr_time           (rx_hdr_time),
      .rx_hdr_tag            (rx_hdr_tag),
      .rx_hdr_fec            (rx_hdr_fec),
      .rx_fc_valid           (rx_fc_valid),
      .rx_fc_bad             (rx_fc_bad),
      .rx_fc_tag             (rx_fc_tag),
      .csr_chan_fec          (csr_chan_fec),
      .csr_chan_prof         (csr_chan_prof),
      .csr_prof              (csr_prof),
      .csr_time              (csr_time),
      .csr_fec_b             (csr_fec_b),
      .csr_fec_settle        (csr_fec_settle),
      .csr_block_timeout     (csr_block_timeout),
      .arb_chan_clear_valid  (arb_chan_clear_valid),
      .arb_chan_clear_channel(arb_chan_clear_channel),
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
      .sus_rd_valid          (sus_rd_valid),
      .sus_rd_ready          (sus_rd_ready),
      .sus_rd_row            (sus_rd_row),
      .sus_rd_word           (sus_rd_word),
      .sus_rsp_valid         (sus_rsp_valid),
      .sus_rsp_data          (sus_rsp_data),
      .fec_busy              (fec_busy),
      .fec_fail_valid        (fec_fail_valid),
      .fec_fail_channel      (fec_fail_channel),
      .fx_event              (fec_event),
      .fec_idle              (fec_idle)
  );

endmodule
