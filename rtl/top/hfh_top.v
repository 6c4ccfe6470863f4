// Feed handler top level: four receivers, arbiter, message unit and register file.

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

  // MESSAGE UNIT OUTPUTS
  wire msg_tvalid;
  wire [HFH_LANES-1:0] msg_done_valid;
  wire [HFH_LANES*HFH_CH_W-1:0] msg_done_channel;
  wire msg_idle;
  wire [EV_W-1:0] msg_event;
  wire unused_fix_beat_ready;
  wire unused_hold_beat_ready;

  // RECEIVERS
  wire [L*HFH_DATA_W-1:0] s_tdata = {s_rec_tdata, s_r_tdata, s_b_tdata, s_a_tdata};
  wire [L*HFH_KEEP_W-1:0] s_tkeep = {s_rec_tkeep, s_r_tkeep, s_b_tkeep, s_a_tkeep};
  wire [L-1:0] s_tlast = {s_rec_tlast, s_r_tlast, s_b_tlast, s_a_tlast};
  wire [L-1:0] s_tuser = {s_rec_tuser, s_r_tuser, s_b_tuser, s_a_tuser};
  wire [L-1:0] s_tvalid = {s_rec_tvalid, s_r_tvalid, s_b_tvalid, s_a_tvalid};
  wire [L-1:0] s_tready;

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
          .rx_event      (rx_event[line*HFH_RX_EV_N+:HFH_RX_EV_N])
      );
    end
  endgenerate

  // ARBITER
  hfh_arb u_arb (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .clear                 (csr_clear),
      .quiesce               (csr_quiesce),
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
      .chan_prof             (csr_chan_prof),
      .prof                  (csr_prof),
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
      .arb_chk_valid         (arb_chk_valid),
      .arb_chk_bad           (arb_chk_bad),
      .arb_chk_channel       (arb_chk_channel),
      .arb_chk_first         (arb_chk_first),
      .arb_chk_end           (arb_chk_end),
      .arb_chk_time          (arb_chk_time),
      .msg_done_valid        (msg_done_valid),
      .msg_done_channel      (msg_done_channel),
      .chan_rst_valid        (csr_chan_rst_valid),
      .chan_rst_channel      (csr_chan_rst_channel),
      .chan_rst_busy         (arb_chan_rst_busy),
      .arb_chan_clear_valid  (arb_chan_clear_valid),
      .arb_chan_clear_channel(arb_chan_clear_channel),
      .stat_channel          (csr_stat_channel),
      .stat_expect           (arb_stat_expect),
      .stat_state            (arb_stat_state),
      .arb_event             (arb_event)
  );

  // MESSAGE UNIT
  // The fix and hold lanes are tied off until their units exist.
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
      .arb_chk_valid         (arb_chk_valid),
      .arb_chk_bad           (arb_chk_bad),
      .arb_chk_channel       (arb_chk_channel),
      .arb_chk_first         (arb_chk_first),
      .arb_chk_end           (arb_chk_end),
      .arb_chk_time          (arb_chk_time),
      .arb_chan_clear_valid  (arb_chan_clear_valid),
      .arb_chan_clear_channel(arb_chan_clear_channel),
      .fix_beat_valid        (1'b0),
      .fix_beat_ready        (unused_fix_beat_ready),
      .fix_beat_data         ({HFH_DATA_W{1'b0}}),
      .fix_beat_keep         ({HFH_KEEP_W{1'b0}}),
      .fix_beat_first        (1'b0),
      .fix_beat_last         (1'b0),
      .fix_dec_valid         (1'b0),
      .fix_dec_action        (HFH_ACT_DISCARD),
      .fix_dec_channel       ({HFH_CH_W{1'b0}}),
      .fix_dec_seq           ({HFH_SEQ_W{1'b0}}),
      .fix_dec_skip          ({HFH_SKIP_W{1'b0}}),
      .fix_dec_count         ({HFH_CNT_W{1'b0}}),
      .fix_dec_plen          ({HFH_PLEN_W{1'b0}}),
      .fix_dec_poff          ({HFH_POFF_W{1'b0}}),
      .fix_dec_moff          ({HFH_MOFF_W{1'b0}}),
      .fix_dec_lenfmt        (4'd0),
      .fix_dec_seqw          (4'd0),
      .fix_dec_time          ({HFH_TS_W{1'b0}}),
      .fix_dec_flags         (3'd0),
      .fix_chk_valid         (1'b0),
      .fix_chk_bad           (1'b0),
      .fix_chk_channel       ({HFH_CH_W{1'b0}}),
      .fix_chk_first         ({HFH_SEQ_W{1'b0}}),
      .fix_chk_end           ({HFH_SEQ_W{1'b0}}),
      .fix_chk_time          ({HFH_TS_W{1'b0}}),
      .hold_beat_valid       (1'b0),
      .hold_beat_ready       (unused_hold_beat_ready),
      .hold_beat_data        ({HFH_DATA_W{1'b0}}),
      .hold_beat_keep        ({HFH_KEEP_W{1'b0}}),
      .hold_beat_first       (1'b0),
      .hold_beat_last        (1'b0),
      .hold_dec_valid        (1'b0),
      .hold_dec_action       (HFH_ACT_DISCARD),
      .hold_dec_channel      ({HFH_CH_W{1'b0}}),
      .hold_dec_seq          ({HFH_SEQ_W{1'b0}}),
      .hold_dec_skip         ({HFH_SKIP_W{1'b0}}),
      .hold_dec_count        ({HFH_CNT_W{1'b0}}),
      .hold_dec_plen         ({HFH_PLEN_W{1'b0}}),
      .hold_dec_poff         ({HFH_POFF_W{1'b0}}),
      .hold_dec_moff         ({HFH_MOFF_W{1'b0}}),
      .hold_dec_lenfmt       (4'd0),
      .hold_dec_seqw         (4'd0),
      .hold_dec_time         ({HFH_TS_W{1'b0}}),
      .hold_dec_flags        (3'd0),
      .hold_chk_valid        (1'b0),
      .hold_chk_bad          (1'b0),
      .hold_chk_channel      ({HFH_CH_W{1'b0}}),
      .hold_chk_first        ({HFH_SEQ_W{1'b0}}),
      .hold_chk_end          ({HFH_SEQ_W{1'b0}}),
      .hold_chk_time         ({HFH_TS_W{1'b0}}),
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
      .msg_event             (msg_event)
  );

  // REGISTER FILE
  // The arbiter and the message unit raise disjoint events, so OR merges them.
  wire [EV_W-1:0] am_event = arb_event | msg_event;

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
      .arb_chan_rst_busy   (arb_chan_rst_busy),
      .arb_stat_expect     (arb_stat_expect),
      .arb_stat_state      (arb_stat_state),
      .rx_event            (rx_event),
      .am_event            (am_event),
      .msg_idle            (msg_idle),
      .req_idle            (1'b1)
  );

  assign m_msg_tvalid = msg_tvalid & rst_sync_n;
  assign pready       = csr_pready & rst_sync_n;
  assign irq          = csr_irq & rst_sync_n;

  // REQUEST OUTPUT
  // The request unit is not built, so the output stays idle.
  assign m_req_tdata  = {HFH_DATA_W{1'b0}};
  assign m_req_tkeep  = {HFH_KEEP_W{1'b0}};
  assign m_req_tlast  = 1'b0;
  assign m_req_tvalid = 1'b0;

endmodule
