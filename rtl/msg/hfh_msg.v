// Message unit: six lanes that split packets into messages, and the output scheduler.

module hfh_msg (
    clk,
    rst_n,
    clear,
    quiesce,
    rx_beat_valid,
    rx_beat_data,
    rx_beat_keep,
    rx_beat_first,
    rx_beat_last,
    arb_dec_valid,
    arb_dec_action,
    arb_dec_channel,
    arb_dec_seq,
    arb_dec_skip,
    arb_dec_count,
    arb_dec_plen,
    arb_dec_poff,
    arb_dec_moff,
    arb_dec_lenfmt,
    arb_dec_seqw,
    arb_dec_time,
    arb_dec_flags,
    arb_dec_epoch,
    arb_chk_valid,
    arb_chk_bad,
    arb_chk_channel,
    arb_chk_first,
    arb_chk_end,
    arb_chk_time,
    arb_chan_clear_valid,
    arb_chan_clear_channel,
    fix_beat_valid,
    fix_beat_ready,
    fix_beat_data,
    fix_beat_keep,
    fix_beat_first,
    fix_beat_last,
    fix_dec_valid,
    fix_dec_action,
    fix_dec_channel,
    fix_dec_seq,
    fix_dec_skip,
    fix_dec_count,
    fix_dec_plen,
    fix_dec_poff,
    fix_dec_moff,
    fix_dec_lenfmt,
    fix_dec_seqw,
    fix_dec_time,
    fix_dec_flags,
    fix_chk_valid,
    fix_chk_bad,
    fix_chk_channel,
    fix_chk_first,
    fix_chk_end,
    fix_chk_time,
    hold_beat_valid,
    hold_beat_ready,
    hold_beat_data,
    hold_beat_keep,
    hold_beat_first,
    hold_beat_last,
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
    hold_chk_valid,
    hold_chk_bad,
    hold_chk_channel,
    hold_chk_first,
    hold_chk_end,
    hold_chk_time,
    m_tdata,
    m_tkeep,
    m_tlast,
    m_tid,
    m_tuser,
    m_tvalid,
    m_tready,
    msg_done_valid,
    msg_done_channel,
    msg_idle,
    msg_event,
    msg_admit_valid,
    msg_admit_divert,
    msg_admit_follow,
    msg_admit_index,
    msg_admit_channel
);

  `include "hfh_defs.vh"

  localparam L = HFH_LINES;
  localparam BEAT_W = HFH_DATA_W + HFH_KEEP_W + 1;
  localparam HEAD_W = HFH_OUT_USER_W + BEAT_W;
  localparam EV_W = HFH_EV_CNT_W;
  localparam STAMP_W = 5;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire quiesce;

  // LINES 0 TO 3
  input wire [L-1:0] rx_beat_valid;
  input wire [L*HFH_DATA_W-1:0] rx_beat_data;
  input wire [L*HFH_KEEP_W-1:0] rx_beat_keep;
  input wire [L-1:0] rx_beat_first;
  input wire [L-1:0] rx_beat_last;

  input wire [L-1:0] arb_dec_valid;
  input wire [L*HFH_ACT_W-1:0] arb_dec_action;
  input wire [L*HFH_CH_W-1:0] arb_dec_channel;
  input wire [L*HFH_SEQ_W-1:0] arb_dec_seq;
  input wire [L*HFH_SKIP_W-1:0] arb_dec_skip;
  input wire [L*HFH_CNT_W-1:0] arb_dec_count;
  input wire [L*HFH_PLEN_W-1:0] arb_dec_plen;
  input wire [L*HFH_POFF_W-1:0] arb_dec_poff;
  input wire [L*HFH_MOFF_W-1:0] arb_dec_moff;
  input wire [L*4-1:0] arb_dec_lenfmt;
  input wire [L*4-1:0] arb_dec_seqw;
  input wire [L*HFH_TS_W-1:0] arb_dec_time;
  input wire [L*3-1:0] arb_dec_flags;
  input wire [L-1:0] arb_dec_epoch;

  input wire [L-1:0] arb_chk_valid;
  input wire [L-1:0] arb_chk_bad;
  input wire [L*HFH_CH_W-1:0] arb_chk_channel;
  input wire [L*HFH_SEQ_W-1:0] arb_chk_first;
  input wire [L*HFH_SEQ_W-1:0] arb_chk_end;
  input wire [L*HFH_TS_W-1:0] arb_chk_time;

  input wire arb_chan_clear_valid;
  input wire [HFH_CH_W-1:0] arb_chan_clear_channel;

  // FIX LANE
  input wire fix_beat_valid;
  output wire fix_beat_ready;
  input wire [HFH_DATA_W-1:0] fix_beat_data;
  input wire [HFH_KEEP_W-1:0] fix_beat_keep;
  input wire fix_beat_first;
  input wire fix_beat_last;
  input wire fix_dec_valid;
  input wire [HFH_ACT_W-1:0] fix_dec_action;
  input wire [HFH_CH_W-1:0] fix_dec_channel;
  input wire [HFH_SEQ_W-1:0] fix_dec_seq;
  input wire [HFH_SKIP_W-1:0] fix_dec_skip;
  input wire [HFH_CNT_W-1:0] fix_dec_count;
  input wire [HFH_PLEN_W-1:0] fix_dec_plen;
  input wire [HFH_POFF_W-1:0] fix_dec_poff;
  input wire [HFH_MOFF_W-1:0] fix_dec_moff;
  input wire [3:0] fix_dec_lenfmt;
  input wire [3:0] fix_dec_seqw;
  input wire [HFH_TS_W-1:0] fix_dec_time;
  input wire [2:0] fix_dec_flags;
  input wire fix_chk_valid;
  input wire fix_chk_bad;
  input wire [HFH_CH_W-1:0] fix_chk_channel;
  input wire [HFH_SEQ_W-1:0] fix_chk_first;
  input wire [HFH_SEQ_W-1:0] fix_chk_end;
  input wire [HFH_TS_W-1:0] fix_chk_time;

  // HOLD LANE
  input wire hold_beat_valid;
  output wire hold_beat_ready;
  input wire [HFH_DATA_W-1:0] hold_beat_data;
  input wire [HFH_KEEP_W-1:0] hold_beat_keep;
  input wire hold_beat_first;
  input wire hold_beat_last;
  input wire hold_dec_valid;
  input wire [HFH_ACT_W-1:0] hold_dec_action;
  input wire [HFH_CH_W-1:0] hold_dec_channel;
  input wire [HFH_SEQ_W-1:0] hold_dec_seq;
  input wire [HFH_SKIP_W-1:0] hold_dec_skip;
  input wire [HFH_CNT_W-1:0] hold_dec_count;
  input wire [HFH_PLEN_W-1:0] hold_dec_plen;
  input wire [HFH_POFF_W-1:0] hold_dec_poff;
  input wire [HFH_MOFF_W-1:0] hold_dec_moff;
  input wire [3:0] hold_dec_lenfmt;
  input wire [3:0] hold_dec_seqw;
  input wire [HFH_TS_W-1:0] hold_dec_time;
  input wire [2:0] hold_dec_flags;
  input wire hold_chk_valid;
  input wire hold_chk_bad;
  input wire [HFH_CH_W-1:0] hold_chk_channel;
  input wire [HFH_SEQ_W-1:0] hold_chk_first;
  input wire [HFH_SEQ_W-1:0] hold_chk_end;
  input wire [HFH_TS_W-1:0] hold_chk_time;

  // OUTPUT
  output wire [HFH_DATA_W-1:0] m_tdata;
  output wire [HFH_KEEP_W-1:0] m_tkeep;
  output wire m_tlast;
  output wire [HFH_LANE_W-1:0] m_tid;
  output wire [HFH_OUT_USER_W-1:0] m_tuser;
  output wire m_tvalid;
  input wire m_tready;

  output wire [HFH_LANES-1:0] msg_done_valid;
  output wire [HFH_LANES*HFH_CH_W-1:0] msg_done_channel;
  output wire msg_idle;
  output wire [HFH_AM_EV_N*EV_W-1:0] msg_event;

  output wire [HFH_LANES-1:0] msg_admit_valid;
  output wire [HFH_LANES-1:0] msg_admit_divert;
  output wire [HFH_LANES-1:0] msg_admit_follow;
  output wire [HFH_LANES*HFH_CNT_W-1:0] msg_admit_index;
  output wire [HFH_LANES*HFH_CH_W-1:0] msg_admit_channel;

  // ---------------------------------------------------------------------------------------
  // LANE INPUTS, FLAT BY LANE
  // ---------------------------------------------------------------------------------------

  wire [HFH_LANES-1:0] beat_valid;
  wire [HFH_LANES-1:0] beat_ready;
  wire [HFH_LANES*HFH_DATA_W-1:0] beat_data;
  wire [HFH_LANES*HFH_KEEP_W-1:0] beat_keep;
  wire [HFH_LANES-1:0] beat_first;
  wire [HFH_LANES-1:0] beat_last;
  wire [HFH_LANES-1:0] dec_valid;
  wire [HFH_LANES*HFH_ACT_W-1:0] dec_action;
  wire [HFH_LANES*HFH_CH_W-1:0] dec_channel;
  wire [HFH_LANES*HFH_SEQ_W-1:0] dec_seq;
  wire [HFH_LANES*HFH_SKIP_W-1:0] dec_skip;
  wire [HFH_LANES*HFH_CNT_W-1:0] dec_count;
  wire [HFH_LANES*HFH_PLEN_W-1:0] dec_plen;
  wire [HFH_LANES*HFH_POFF_W-1:0] dec_poff;
  wire [HFH_LANES*HFH_MOFF_W-1:0] dec_moff;
  wire [HFH_LANES*4-1:0] dec_lenfmt;
  wire [HFH_LANES*4-1:0] dec_seqw;
  wire [HFH_LANES*HFH_TS_W-1:0] dec_time;
  wire [HFH_LANES*3-1:0] dec_flags;
  wire [HFH_LANES-1:0] dec_epoch;
  wire [HFH_LANES-1:0] chk_valid;
  wire [HFH_LANES-1:0] chk_bad;
  wire [HFH_LANES*HFH_CH_W-1:0] chk_channel;
  wire [HFH_LANES*HFH_SEQ_W-1:0] chk_first;
  wire [HFH_LANES*HFH_SEQ_W-1:0] chk_end;
  wire [HFH_LANES*HFH_TS_W-1:0] chk_time;

  assign beat_valid = {hold_beat_valid, fix_beat_valid, rx_beat_valid};
  assign beat_data = {hold_beat_data, fix_beat_data, rx_beat_data};
  assign beat_keep = {hold_beat_keep, fix_beat_keep, rx_beat_keep};
  assign beat_first = {hold_beat_first, fix_beat_first, rx_beat_first};
  assign beat_last = {hold_beat_last, fix_beat_last, rx_beat_last};
  assign fix_beat_ready = beat_ready[HFH_LANE_FIX];
  assign hold_beat_ready = beat_ready[HFH_LANE_HOLD];

  assign dec_valid = {hold_dec_valid, fix_dec_valid, arb_dec_valid};
  assign dec_action = {hold_dec_action, fix_dec_action, arb_dec_action};
  assign dec_channel = {hold_dec_channel, fix_dec_channel, arb_dec_channel};
  assign dec_seq = {hold_dec_seq, fix_dec_seq, arb_dec_seq};
  assign dec_skip = {hold_dec_skip, fix_dec_skip, arb_dec_skip};
  assign dec_count = {hold_dec_count, fix_dec_count, arb_dec_count};
  assign dec_plen = {hold_dec_plen, fix_dec_plen, arb_dec_plen};
  assign dec_poff = {hold_dec_poff, fix_dec_poff, arb_dec_poff};
  assign dec_moff = {hold_dec_moff, fix_dec_moff, arb_dec_moff};
  assign dec_lenfmt = {hold_dec_lenfmt, fix_dec_lenfmt, arb_dec_lenfmt};
  assign dec_seqw = {hold_dec_seqw, fix_dec_seqw, arb_dec_seqw};
  assign dec_time = {hold_dec_time, fix_dec_time, arb_dec_time};
  assign dec_flags = {hold_dec_flags, fix_dec_flags, arb_dec_flags};
  assign dec_epoch = {2'b00, arb_dec_epoch};

  assign chk_valid = {hold_chk_valid, fix_chk_valid, arb_chk_valid};
  assign chk_bad = {hold_chk_bad, fix_chk_bad, arb_chk_bad};
  assign chk_channel = {hold_chk_channel, fix_chk_channel, arb_chk_channel};
  assign chk_first = {hold_chk_first, fix_chk_first, arb_chk_first};
  assign chk_end = {hold_chk_end, fix_chk_end, arb_chk_end};
  assign chk_time = {hold_chk_time, fix_chk_time, arb_chk_time};

  // ---------------------------------------------------------------------------------------
  // LANES
  // ---------------------------------------------------------------------------------------

  wire [HFH_LANES*HFH_CH_W-1:0] flag_channel;
  wire [HFH_LANES*2-1:0] flag_pending;
  wire [HFH_LANES-1:0] flag_write;
  wire [HFH_LANES*HFH_CH_W-1:0] flag_write_channel;
  wire [HFH_LANES*2-1:0] flag_keep;
  wire [HFH_LANES*2-1:0] flag_set;
  wire [HFH_LANES-1:0] head_valid;
  wire [HFH_LANES*HEAD_W-1:0] head_data;
  wire [HFH_LANES*(STAMP_W+1)-1:0] head_stamp;
  wire [HFH_LANES-1:0] fast_valid;
  wire [HFH_LANES*HEAD_W-1:0] fast_data;
  wire [HFH_LANES-1:0] fast_pop;
  reg [STAMP_W-1:0] now_q;

  // ARRIVAL CLOCK
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q <= {STAMP_W{1'b0}};
    end else if (clear) begin
      now_q <= {STAMP_W{1'b0}};
    end else begin
      now_q <= now_q + 1'b1;
    end
  end

  // QUIESCE REGISTER
  // The lanes and the scheduler see quiesce one cycle late, which keeps the input off the
  // splitter's admission path. msg_idle waits for the registered copy, so no message can
  // start after the idle report that lets the clear begin. The copy is cleared with the
  // datapath, so a beat in the first cycle after the clear is not flushed.
  reg quiesce_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiesce_q <= 1'b0;
    end else if (clear) begin
      quiesce_q <= 1'b0;
    end else begin
      quiesce_q <= quiesce;
    end
  end

  wire [HFH_LANES-1:0] head_pop;
  wire [HFH_LANES-1:0] head_cancel;
  wire [HFH_LANES-1:0] lane_quiet;
  wire [HFH_LANES-1:0] beat_sent;
  wire [HFH_LANES-1:0] ev_overflow;
  wire [HFH_LANES-1:0] ev_malformed;
  // Beats dropped at a full input queue, observed by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [HFH_LANES-1:0] in_dropped;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar g;
  generate
    for (g = 0; g < HFH_LANES; g = g + 1) begin : g_lane
      hfh_msg_lane #(
          .STALL_EN((g >= HFH_LINES) ? 1 : 0)
      ) u_lane (
          .clk               (clk),
          .rst_n             (rst_n),
          .clear             (clear),
          .quiesce           (quiesce_q),
          .now               (now_q),
          .beat_valid        (beat_valid[g]),
          .beat_ready        (beat_ready[g]),
          .beat_data         (beat_data[g*HFH_DATA_W+:HFH_DATA_W]),
          .beat_keep         (beat_keep[g*HFH_KEEP_W+:HFH_KEEP_W]),
          .beat_first        (beat_first[g]),
          .beat_last         (beat_last[g]),
          .dec_valid         (dec_valid[g]),
          .dec_action        (dec_action[g*HFH_ACT_W+:HFH_ACT_W]),
          .dec_channel       (dec_channel[g*HFH_CH_W+:HFH_CH_W]),
          .dec_seq           (dec_seq[g*HFH_SEQ_W+:HFH_SEQ_W]),
          .dec_skip          (dec_skip[g*HFH_SKIP_W+:HFH_SKIP_W]),
          .dec_count         (dec_count[g*HFH_CNT_W+:HFH_CNT_W]),
          .dec_plen          (dec_plen[g*HFH_PLEN_W+:HFH_PLEN_W]),
          .dec_poff          (dec_poff[g*HFH_POFF_W+:HFH_POFF_W]),
          .dec_moff          (dec_moff[g*HFH_MOFF_W+:HFH_MOFF_W]),
          .dec_lenfmt        (dec_lenfmt[g*4+:4]),
          .dec_seqw          (dec_seqw[g*4+:4]),
          .dec_time          (dec_time[g*HFH_TS_W+:HFH_TS_W]),
          .dec_flags         (dec_flags[g*3+:3]),
          .dec_epoch         (dec_epoch[g]),
          .chk_valid         (chk_valid[g]),
          .chk_bad           (chk_bad[g]),
          .chk_channel       (chk_channel[g*HFH_CH_W+:HFH_CH_W]),
          .chk_first         (chk_first[g*HFH_SEQ_W+:HFH_SEQ_W]),
          .chk_end           (chk_end[g*HFH_SEQ_W+:HFH_SEQ_W]),
          .chk_time          (chk_time[g*HFH_TS_W+:HFH_TS_W]),
          .chan_clear_valid  (arb_chan_clear_valid),
          .chan_clear_channel(arb_chan_clear_channel),
          .flag_channel      (flag_channel[g*HFH_CH_W+:HFH_CH_W]),
          .flag_pending      (flag_pending[g*2+:2]),
          .flag_write        (flag_write[g]),
          .flag_write_channel(flag_write_channel[g*HFH_CH_W+:HFH_CH_W]),
          .flag_keep         (flag_keep[g*2+:2]),
          .flag_set          (flag_set[g*2+:2]),
          .head_valid        (head_valid[g]),
          .head_data         (head_data[g*HEAD_W+:HEAD_W]),
          .head_stamp        (head_stamp[g*(STAMP_W+1)+:STAMP_W+1]),
          .head_pop          (head_pop[g]),
          .head_cancel       (head_cancel[g]),
          .fast_valid        (fast_valid[g]),
          .fast_data         (fast_data[g*HEAD_W+:HEAD_W]),
          .fast_pop          (fast_pop[g]),
          .lane_quiet        (lane_quiet[g]),
          .beat_sent         (beat_sent[g]),
          .done_valid        (msg_done_valid[g]),
          .done_channel      (msg_done_channel[g*HFH_CH_W+:HFH_CH_W]),
          .ev_overflow       (ev_overflow[g]),
          .ev_malformed      (ev_malformed[g]),
          .in_dropped        (in_dropped[g]),
          .admit_valid       (msg_admit_valid[g]),
          .admit_divert      (msg_admit_divert[g]),
          .admit_follow      (msg_admit_follow[g]),
          .admit_index       (msg_admit_index[g*HFH_CNT_W+:HFH_CNT_W]),
          .admit_channel     (msg_admit_channel[g*HFH_CH_W+:HFH_CH_W])
      );
    end
  endgenerate

  // ---------------------------------------------------------------------------------------
  // CHANNEL FLAGS
  // ---------------------------------------------------------------------------------------

  hfh_msg_flags u_flags (
      .clk               (clk),
      .rst_n             (rst_n),
      .clear             (clear),
      .lane_channel      (flag_channel),
      .lane_pending      (flag_pending),
      .lane_write        (flag_write),
      .lane_write_channel(flag_write_channel),
      .lane_keep         (flag_keep),
      .lane_set          (flag_set),
      .chan_clear_valid  (arb_chan_clear_valid),
      .chan_clear_channel(arb_chan_clear_channel)
  );

  // ---------------------------------------------------------------------------------------
  // SCHEDULER
  // ---------------------------------------------------------------------------------------

  wire ev_cancel;
  wire ev_gap;
  wire ev_message;
  wire sched_idle;

  assign msg_idle = sched_idle & quiesce_q & (&lane_quiet);

  hfh_msg_sched u_sched (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .quiesce   (quiesce_q),
      .now       (now_q),
      .lane_valid(head_valid),
      .lane_data (head_data),
      .lane_stamp(head_stamp),
      .lane_fast (fast_valid),
      .lane_fast_data(fast_data),
      .lane_fast_pop(fast_pop),
      .lane_cancel(head_cancel),
      .lane_pop  (head_pop),
      .lane_sent (beat_sent),
      .m_tdata   (m_tdata),
      .m_tkeep   (m_tkeep),
      .m_tlast   (m_tlast),
      .m_tid     (m_tid),
      .m_tuser   (m_tuser),
      .m_tvalid  (m_tvalid),
      .m_tready  (m_tready),
      .msg_idle  (sched_idle),
      .ev_cancel (ev_cancel),
      .ev_gap    (ev_gap),
      .ev_message(ev_message)
  );

  // ---------------------------------------------------------------------------------------
  // EVENT COUNTS
  // ---------------------------------------------------------------------------------------

  reg [EV_W-1:0] overflow_count;
  reg [EV_W-1:0] malformed_count;
  integer lane;

  always @* begin
    overflow_count  = {EV_W{1'b0}};
    malformed_count = {EV_W{1'b0}};
    for (lane = 0; lane < HFH_LANES; lane = lane + 1) begin
      overflow_count  = overflow_count + {{(EV_W - 1) {1'b0}}, ev_overflow[lane]};
      malformed_count = malformed_count + {{(EV_W - 1) {1'b0}}, ev_malformed[lane]};
    end
  end

  genvar e;
  generate
    for (e = 0; e < HFH_AM_EV_N; e = e + 1) begin : g_event
      if (e == HFH_AM_EV_CANCEL) begin : g_cancel
        assign msg_event[e*EV_W+:EV_W] = {{(EV_W - 1) {1'b0}}, ev_cancel};
      end else if (e == HFH_AM_EV_GAP) begin : g_gap
        assign msg_event[e*EV_W+:EV_W] = {{(EV_W - 1) {1'b0}}, ev_gap};
      end else if (e == HFH_AM_EV_MESSAGE) begin : g_message
        assign msg_event[e*EV_W+:EV_W] = {{(EV_W - 1) {1'b0}}, ev_message};
      end else if (e == HFH_AM_EV_MSG_OVERFLOW) begin : g_overflow
        assign msg_event[e*EV_W+:EV_W] = overflow_count;
      end else if (e == HFH_AM_EV_MSG_MALFORMED) begin : g_malformed
        assign msg_event[e*EV_W+:EV_W] = malformed_count;
      end else begin : g_none
        assign msg_event[e*EV_W+:EV_W] = {EV_W{1'b0}};
      end
    end
  endgenerate

endmodule
