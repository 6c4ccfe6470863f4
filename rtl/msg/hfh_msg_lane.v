// One message lane: pairs decisions with packets, splits and realigns messages, adds cancels.

module hfh_msg_lane (
    clk,
    rst_n,
    clear,
    quiesce,
    now,
    beat_valid,
    beat_ready,
    beat_data,
    beat_keep,
    beat_first,
    beat_last,
    dec_valid,
    dec_action,
    dec_channel,
    dec_seq,
    dec_skip,
    dec_count,
    dec_plen,
    dec_poff,
    dec_moff,
    dec_lenfmt,
    dec_seqw,
    dec_time,
    dec_flags,
    dec_epoch,
    chk_valid,
    chk_bad,
    chk_channel,
    chk_first,
    chk_end,
    chk_time,
    chan_clear_valid,
    chan_clear_channel,
    flag_channel,
    flag_pending,
    flag_write,
    flag_write_channel,
    flag_keep,
    flag_set,
    head_valid,
    head_data,
    head_stamp,
    head_pop,
    head_cancel,
    fast_valid,
    fast_data,
    fast_pop,
    lane_quiet,
    beat_sent,
    done_valid,
    done_channel,
    ev_overflow,
    ev_malformed,
    in_dropped,
    admit_valid,
    admit_divert,
    admit_follow,
    admit_index,
    admit_channel
);

  `include "hfh_defs.vh"

  parameter integer STALL_EN = 0;  // 1: backpressure the beats, wait for buffer space
  parameter integer IN_DEPTH = 16;
  parameter integer IN_ADDR_W = 4;
  parameter integer IN_HIGH = 12;
  parameter integer DEC_DEPTH = 8;
  parameter integer BUF_DEPTH = 512;
  parameter integer BUF_ADDR_W = 9;
  parameter integer HEAD_DEPTH = 4;
  parameter integer HEAD_ADDR_W = 2;
  parameter integer TOKEN_DEPTH = 32;

  localparam BEAT_W = HFH_DATA_W + HFH_KEEP_W + 1;
  localparam HEAD_W = HFH_OUT_USER_W + BEAT_W;
  localparam STAMP_W = 5;  // arrival cycle, modulo 32, for the scheduler's age order
  localparam PTR_W = 12;  // byte position in the packet's beats, poff + payload offset
  localparam BNUM_W = PTR_W - 3;  // beat number in the packet
  localparam CREDIT_W = BUF_ADDR_W + 1;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire quiesce;
  input wire [STAMP_W-1:0] now;

  input wire beat_valid;
  output wire beat_ready;
  input wire [HFH_DATA_W-1:0] beat_data;
  input wire [HFH_KEEP_W-1:0] beat_keep;
  input wire beat_first;
  input wire beat_last;

  input wire dec_valid;
  input wire [HFH_ACT_W-1:0] dec_action;
  input wire [HFH_CH_W-1:0] dec_channel;
  input wire [HFH_SEQ_W-1:0] dec_seq;
  input wire [HFH_SKIP_W-1:0] dec_skip;
  input wire [HFH_CNT_W-1:0] dec_count;
  input wire [HFH_PLEN_W-1:0] dec_plen;
  input wire [HFH_POFF_W-1:0] dec_poff;
  input wire [HFH_MOFF_W-1:0] dec_moff;
  input wire [3:0] dec_lenfmt;  // {LEN_INCL, LEN_LE, width[1:0]}
  input wire [3:0] dec_seqw;
  input wire [HFH_TS_W-1:0] dec_time;
  input wire [2:0] dec_flags;  // {recovered, session, gap}
  input wire dec_epoch;

  input wire chk_valid;
  input wire chk_bad;
  input wire [HFH_CH_W-1:0] chk_channel;
  input wire [HFH_SEQ_W-1:0] chk_first;
  input wire [HFH_SEQ_W-1:0] chk_end;
  input wire [HFH_TS_W-1:0] chk_time;

  input wire chan_clear_valid;
  input wire [HFH_CH_W-1:0] chan_clear_channel;

  output wire [HFH_CH_W-1:0] flag_channel;
  input wire [1:0] flag_pending;  // {session, gap} of flag_channel
  output wire flag_write;
  output wire [HFH_CH_W-1:0] flag_write_channel;
  output wire [1:0] flag_keep;
  output wire [1:0] flag_set;

  output wire head_valid;
  output wire [HEAD_W-1:0] head_data;
  output wire [STAMP_W:0] head_stamp;  // {fresh, arrival of the first byte}
  input wire head_pop;
  output wire head_cancel;
  output wire fast_valid;  // the beat on fast_data may be sent in this cycle
  output wire [HEAD_W-1:0] fast_data;
  input wire fast_pop;
  output wire lane_quiet;  // no packet waits for its check, lane buffer empty
  input wire beat_sent;

  output wire done_valid;
  output wire [HFH_CH_W-1:0] done_channel;
  output wire ev_overflow;
  output wire ev_malformed;
  output wire in_dropped;

  output wire admit_valid;
  output wire admit_divert;
  output wire admit_follow;
  output wire [HFH_CNT_W-1:0] admit_index;
  output wire [HFH_CH_W-1:0] admit_channel;

  // ---------------------------------------------------------------------------------------
  // INPUT BEAT QUEUE
  // ---------------------------------------------------------------------------------------

  wire                  flushing;
  wire                  chk_flush;
  wire                  holding;
  wire                  beat_take;
  wire                  beat_store;
  wire                  beat_drop;
  wire [    BNUM_W-1:0] w_beats;
  wire [     PTR_W-1:0] w_end;
  wire [   IN_ADDR_W:0] in_count;
  wire [ IN_ADDR_W-1:0] read_offset;
  wire [HFH_DATA_W-1:0] queue_cur;
  wire [HFH_DATA_W-1:0] queue_next;
  wire [   STAMP_W-1:0] queue_stamp;
  wire                  side_valid;
  wire [    BNUM_W-1:0] side_beats;
  wire [     PTR_W-1:0] side_end;
  wire                  side_pop;
  wire [   IN_ADDR_W:0] pop_count;

  assign beat_take = beat_valid & ~flushing & ((STALL_EN == 0) | beat_ready);

  hfh_msg_inq #(
      .DEPTH  (IN_DEPTH),
      .ADDR_W (IN_ADDR_W),
      .BNUM_W (BNUM_W),
      .STAMP_W(STAMP_W)
  ) u_inq (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (clear),
      .flush         (flushing),
      .now           (now),
      .push          (beat_take),
      .push_data     (beat_data),
      .push_keep     (beat_keep),
      .push_last     (beat_last),
      .stored        (beat_store),
      .dropped       (beat_drop),
      .arriving_beats(w_beats),
      .arriving_end  (w_end),
      .count         (in_count),
      .read_offset   (read_offset),
      .cur_data      (queue_cur),
      .cur_stamp     (queue_stamp),
      .next_data     (queue_next),
      .pop_count     (pop_count),
      .pkt_valid     (side_valid),
      .pkt_beats     (side_beats),
      .pkt_end       (side_end),
      .pkt_pop       (side_pop)
  );

  // ---------------------------------------------------------------------------------------
  // DECISIONS AND CHECK RESULTS
  // ---------------------------------------------------------------------------------------

  wire                  ctx_load;
  wire                  ctx_free;
  wire                  chk_pop;
  wire                  chk_empty;
  wire                  chk_head_bad;
  wire [  HFH_CH_W-1:0] cancel_channel;
  wire [ HFH_SEQ_W-1:0] cancel_first;
  wire [ HFH_SEQ_W-1:0] cancel_end;
  wire [  HFH_TS_W-1:0] cancel_time;
  wire                  nx_direct;
  wire                  nx_follow;
  wire [  HFH_CH_W-1:0] nx_channel;
  wire [ HFH_SEQ_W-1:0] nx_seq;
  wire [ HFH_SEQ_W-1:0] nx_mask;
  wire [HFH_SKIP_W-1:0] nx_skip;
  wire [ HFH_CNT_W-1:0] nx_count;
  wire [HFH_PLEN_W-1:0] nx_plen;
  wire [HFH_POFF_W-1:0] nx_poff;
  wire [HFH_MOFF_W-1:0] nx_moff;
  wire [           3:0] nx_lenfmt;
  wire [  HFH_TS_W-1:0] nx_time;
  wire [           2:0] nx_flags;
  wire [  HFH_CH_W-1:0] ctx_channel;
  wire                  admit_end;
  wire                  admit_divert_now;
  wire                  admit_follow_now;
  wire [ HFH_CNT_W-1:0] admit_index_now;

  hfh_msg_decq #(
      .IN_DEPTH (IN_DEPTH),
      .IN_ADDR_W(IN_ADDR_W),
      .DEC_DEPTH(DEC_DEPTH),
      .MARKS_EN ((STALL_EN == 0) ? 1 : 0)
  ) u_decq (
      .clk               (clk),
      .rst_n             (rst_n),
      .clear             (clear),
      .flushing          (flushing),
      .chk_flush         (chk_flush),
      .ctx_free          (ctx_free),
      .ctx_load          (ctx_load),
      .in_count          (in_count),
      .beat_ready        (beat_ready),
      .dec_valid         (dec_valid),
      .dec_action        (dec_action),
      .dec_channel       (dec_channel),
      .dec_seq           (dec_seq),
      .dec_skip          (dec_skip),
      .dec_count         (dec_count),
      .dec_plen          (dec_plen),
      .dec_poff          (dec_poff),
      .dec_moff          (dec_moff),
      .dec_lenfmt        (dec_lenfmt),
      .dec_seqw          (dec_seqw),
      .dec_time          (dec_time),
      .dec_flags         (dec_flags),
      .dec_epoch         (dec_epoch),
      .chk_valid         (chk_valid),
      .chk_bad           (chk_bad),
      .chk_channel       (chk_channel),
      .chk_first         (chk_first),
      .chk_end           (chk_end),
      .chk_time          (chk_time),
      .nx_direct         (nx_direct),
      .nx_channel        (nx_channel),
      .nx_seq            (nx_seq),
      .nx_mask           (nx_mask),
      .nx_skip           (nx_skip),
      .nx_count          (nx_count),
      .nx_plen           (nx_plen),
      .nx_poff           (nx_poff),
      .nx_moff           (nx_moff),
      .nx_lenfmt         (nx_lenfmt),
      .nx_time           (nx_time),
      .nx_flags          (nx_flags),
      .nx_follow         (nx_follow),
      .mark_set          (admit_end & admit_divert_now),
      .mark_channel      (ctx_channel),
      .chan_clear_valid  (chan_clear_valid),
      .chan_clear_channel(chan_clear_channel),
      .chk_pop           (chk_pop),
      .chk_empty         (chk_empty),
      .chk_head_bad      (chk_head_bad),
      .chk_head_channel  (cancel_channel),
      .chk_head_first    (cancel_first),
      .chk_head_end      (cancel_end),
      .chk_head_time     (cancel_time)
  );

  // ---------------------------------------------------------------------------------------
  // SPLITTER
  // ---------------------------------------------------------------------------------------

  wire [      CREDIT_W-1:0] space_beats;
  wire                      resv_ok;
  wire                      resv_take;
  wire                      resv_release;
  wire                      buf_admit;
  wire [      CREDIT_W-1:0] buf_admit_beats;
  wire                      wr_valid;
  wire [    HFH_DATA_W-1:0] wr_data;
  wire [    HFH_KEEP_W-1:0] wr_keep;
  wire                      wr_last;
  wire [HFH_OUT_USER_W-1:0] wr_user;
  wire [       STAMP_W-1:0] wr_stamp;
  wire                      token_push;
  wire                      token_full;
  wire                      token_room;
  wire                      direct_done;
  wire                      overflow;
  wire                      malformed;

  hfh_msg_split #(
      .STALL_EN  (STALL_EN),
      .IN_ADDR_W (IN_ADDR_W),
      .IN_HIGH   (IN_HIGH),
      .BUF_ADDR_W(BUF_ADDR_W)
  ) u_split (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (clear),
      .quiesce         (quiesce),
      .now             (now),
      .beat_data       (beat_data),
      .beat_last       (beat_last),
      .beat_store      (beat_store),
      .in_count        (in_count),
      .read_offset     (read_offset),
      .queue_cur       (queue_cur),
      .queue_next      (queue_next),
      .queue_stamp     (queue_stamp),
      .side_valid      (side_valid),
      .side_beats      (side_beats),
      .side_end        (side_end),
      .side_pop        (side_pop),
      .w_beats         (w_beats),
      .w_end           (w_end),
      .pop_count       (pop_count),
      .flushing        (flushing),
      .chk_flush       (chk_flush),
      .holding         (holding),
      .ctx_free        (ctx_free),
      .ctx_load        (ctx_load),
      .nx_direct       (nx_direct),
      .nx_follow       (nx_follow),
      .nx_channel      (nx_channel),
      .nx_seq          (nx_seq),
      .nx_mask         (nx_mask),
      .nx_skip         (nx_skip),
      .nx_count        (nx_count),
      .nx_plen         (nx_plen),
      .nx_poff         (nx_poff),
      .nx_moff         (nx_moff),
      .nx_lenfmt       (nx_lenfmt),
      .nx_time         (nx_time),
      .nx_flags        (nx_flags),
      .chk_pop         (chk_pop),
      .chk_empty       (chk_empty),
      .chk_head_bad    (chk_head_bad),
      .cancel_channel  (cancel_channel),
      .cancel_first    (cancel_first),
      .cancel_end      (cancel_end),
      .cancel_time     (cancel_time),
      .ctx_channel     (ctx_channel),
      .flag_pending    (flag_pending),
      .flag_write      (flag_write),
      .flag_keep       (flag_keep),
      .flag_set        (flag_set),
      .space_beats     (space_beats),
      .resv_ok         (resv_ok),
      .resv_take       (resv_take),
      .resv_release    (resv_release),
      .buf_admit       (buf_admit),
      .buf_admit_beats (buf_admit_beats),
      .wr_valid        (wr_valid),
      .wr_data         (wr_data),
      .wr_keep         (wr_keep),
      .wr_last         (wr_last),
      .wr_user         (wr_user),
      .wr_stamp        (wr_stamp),
      .token_push      (token_push),
      .token_full      (token_full),
      .token_room      (token_room),
      .direct_done     (direct_done),
      .overflow        (overflow),
      .malformed       (malformed),
      .admit_end       (admit_end),
      .admit_divert_now(admit_divert_now),
      .admit_follow_now(admit_follow_now),
      .admit_index_now (admit_index_now)
  );

  assign flag_channel = ctx_channel;
  assign flag_write_channel = ctx_channel;

  // ---------------------------------------------------------------------------------------
  // LANE BUFFER
  // ---------------------------------------------------------------------------------------

  wire                lbuf_path_idle;
  wire [CREDIT_W-1:0] lbuf_ram_count;

  hfh_msg_lbuf #(
      .BUF_DEPTH  (BUF_DEPTH),
      .BUF_ADDR_W (BUF_ADDR_W),
      .HEAD_DEPTH (HEAD_DEPTH),
      .HEAD_ADDR_W(HEAD_ADDR_W)
  ) u_lbuf (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .resv_take   (resv_take),
      .resv_release(resv_release),
      .admit       (buf_admit),
      .admit_beats (buf_admit_beats),
      .space_beats (space_beats),
      .resv_ok     (resv_ok),
      .wr_valid    (wr_valid),
      .wr_data     (wr_data),
      .wr_keep     (wr_keep),
      .wr_last     (wr_last),
      .wr_user     (wr_user),
      .wr_stamp    (wr_stamp),
      .head_valid  (head_valid),
      .head_data   (head_data),
      .head_stamp  (head_stamp),
      .head_pop    (head_pop),
      .head_cancel (head_cancel),
      .fast_valid  (fast_valid),
      .fast_data   (fast_data),
      .fast_pop    (fast_pop),
      .ram_count   (lbuf_ram_count),
      .path_idle   (lbuf_path_idle)
  );

  // ---------------------------------------------------------------------------------------
  // REPORTS
  // ---------------------------------------------------------------------------------------

  hfh_msg_done #(
      .TOKEN_DEPTH(TOKEN_DEPTH)
  ) u_done (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (clear),
      .chan            (ctx_channel),
      .wr_valid        (wr_valid),
      .beat_sent       (beat_sent),
      .token_push      (token_push),
      .token_full      (token_full),
      .token_room      (token_room),
      .direct_done     (direct_done),
      .overflow        (overflow),
      .malformed       (malformed),
      .admit_end       (admit_end),
      .admit_divert_now(admit_divert_now),
      .admit_follow_now(admit_follow_now),
      .admit_index_now (admit_index_now),
      .done_valid      (done_valid),
      .done_channel    (done_channel),
      .ev_overflow     (ev_overflow),
      .ev_malformed    (ev_malformed),
      .admit_valid     (admit_valid),
      .admit_divert    (admit_divert),
      .admit_follow    (admit_follow),
      .admit_index     (admit_index),
      .admit_channel   (admit_channel)
  );

  assign in_dropped = beat_drop;
  assign lane_quiet = ~holding & lbuf_path_idle & ~head_valid;

  wire unused_lane = beat_first ^ (^lbuf_ram_count);

endmodule
