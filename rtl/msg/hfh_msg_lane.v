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
    chk_valid,
    chk_bad,
    chk_channel,
    chk_first,
    chk_end,
    chk_time,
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
    fast_valid,
    beat_sent,
    done_valid,
    done_channel,
    ev_overflow,
    ev_malformed,
    in_dropped
);

  `include "hfh_defs.vh"

  parameter integer STALL_EN = 0;  // 1: backpressure the beats, wait for buffer space
  parameter integer IN_DEPTH = 16;
  parameter integer IN_ADDR_W = 4;
  parameter integer IN_HIGH = 12;
  parameter integer DEC_DEPTH = 8;
  parameter integer BUF_DEPTH = 512;
  parameter integer BUF_ADDR_W = 9;
  parameter integer SB_DEPTH = 16;
  parameter integer SB_ADDR_W = 4;
  parameter integer HEAD_DEPTH = 4;
  parameter integer HEAD_ADDR_W = 2;
  parameter integer TOKEN_DEPTH = 32;

  localparam BEAT_W = HFH_DATA_W + HFH_KEEP_W + 1;
  localparam HEAD_W = HFH_OUT_USER_W + BEAT_W;
  localparam STAMP_W = 5;  // arrival cycle, modulo 32, for the scheduler's age order
  localparam PTR_W = 12;  // byte position in the packet's beats, poff + payload offset
  localparam BNUM_W = PTR_W - 3;  // beat number in the packet
  localparam LEN_W = 17;  // message length, field plus its own width
  localparam CREDIT_W = BUF_ADDR_W + 1;
  localparam MARK_W = 12;  // beat counters for done tokens, beyond any buffer fill
  localparam DEC_W = HFH_ACT_W + HFH_CH_W + HFH_SEQ_W + HFH_SKIP_W + HFH_CNT_W + HFH_PLEN_W +
      HFH_POFF_W + HFH_MOFF_W + 4 + 4 + HFH_TS_W + 3;
  localparam CHK_W = 1 + HFH_CH_W + HFH_SEQ_W + HFH_SEQ_W + HFH_TS_W;
  localparam TOKEN_W = HFH_CH_W + MARK_W;
  localparam [IN_ADDR_W:0] IN_FULL = IN_DEPTH[IN_ADDR_W:0];
  localparam [IN_ADDR_W:0] IN_HIGH_COUNT = IN_HIGH[IN_ADDR_W:0];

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

  input wire chk_valid;
  input wire chk_bad;
  input wire [HFH_CH_W-1:0] chk_channel;
  input wire [HFH_SEQ_W-1:0] chk_first;
  input wire [HFH_SEQ_W-1:0] chk_end;
  input wire [HFH_TS_W-1:0] chk_time;

  output wire [HFH_CH_W-1:0] flag_channel;
  input wire [1:0] flag_pending;  // {session, gap} of flag_channel
  output reg flag_write;
  output wire [HFH_CH_W-1:0] flag_write_channel;
  output reg [1:0] flag_keep;
  output reg [1:0] flag_set;

  output wire head_valid;
  output wire [HEAD_W-1:0] head_data;
  output wire [STAMP_W:0] head_stamp;  // {fresh, arrival of the first byte}
  input wire head_pop;
  output wire fast_valid;  // the beat on head_data may be sent in this cycle
  input wire beat_sent;

  output wire done_valid;
  output wire [HFH_CH_W-1:0] done_channel;
  output wire ev_overflow;
  output wire ev_malformed;
  output wire in_dropped;

  // ---------------------------------------------------------------------------------------
  // INPUT BEAT QUEUE
  // ---------------------------------------------------------------------------------------

  wire                  flushing;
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
  reg  [   IN_ADDR_W:0] pop_count;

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

  reg                        ctx_valid_q;
  reg                        direct_q;
  reg  [       HFH_CH_W-1:0] chan_q;
  reg  [      HFH_SEQ_W-1:0] seq_q;  // sequence of the next delivered message
  reg  [      HFH_SEQ_W-1:0] seq_mask_q;
  reg  [     HFH_SKIP_W-1:0] skip_q;
  reg  [      HFH_CNT_W-1:0] left_q;  // messages still to parse
  reg  [          PTR_W-1:0] ptr_q;
  reg  [          PTR_W-1:0] end_q;  // position just past the venue payload
  reg  [       HFH_TS_W-1:0] time_q;
  reg  [                2:0] flags_q;
  reg                        len_two_q;
  reg                        len_le_q;
  reg                        len_incl_q;
  reg  [         BNUM_W-1:0] head_q;  // beat number at the head of the queue
  reg                        msgs_done_q;
  reg                        beats_done_q;
  reg                        chk_done_q;
  reg                        in_msg_q;
  reg  [          LEN_W-1:0] rem_q;  // bytes left in the message being sent
  reg                        first_q;  // no message delivered yet
  reg                        wrote_q;  // a beat of the packet entered the buffer
  reg                        resv_q;  // cancel space held
  reg                        resv_wait_q;
  reg                        snap_wait_q;
  reg  [                1:0] snap_q;  // channel flags before the packet
  reg                        trunc_q;  // the frame ended inside the message being sent

  wire [          DEC_W-1:0] dec_word;
  wire [          DEC_W-1:0] dec_head;
  wire [          DEC_W-1:0] dec_next;
  wire                       dec_full;
  wire                       dec_empty;
  wire [$clog2(DEC_DEPTH):0] dec_count_fifo;
  wire                       dec_push;
  wire                       dec_pop;
  wire [          CHK_W-1:0] chk_head;
  wire                       chk_full;
  wire                       chk_empty;
  wire [$clog2(DEC_DEPTH):0] chk_count_fifo;
  wire                       chk_push;
  wire                       chk_pop;
  wire                       ctx_load;
  wire                       ctx_free;
  wire                       finish;

  assign dec_word = {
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
    dec_flags
  };

  // A decision goes straight to the context when nothing waits ahead of it.
  assign ctx_free = ~ctx_valid_q | finish;
  assign ctx_load = ~flushing & ctx_free & (~dec_empty | dec_valid);
  assign dec_next = dec_empty ? dec_word : dec_head;
  assign dec_push = ~flushing & dec_valid & ~(ctx_load & dec_empty);
  assign dec_pop = ~dec_empty & (flushing | ctx_load);

  hfh_fifo #(
      .WIDTH(DEC_W),
      .DEPTH(DEC_DEPTH)
  ) u_dec_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .push     (dec_push),
      .push_data(dec_word),
      .full     (dec_full),
      .pop      (dec_pop),
      .pop_data (dec_head),
      .empty    (dec_empty),
      .count    (dec_count_fifo)
  );

  assign chk_push = ~flushing & chk_valid;

  hfh_fifo #(
      .WIDTH(CHK_W),
      .DEPTH(DEC_DEPTH)
  ) u_chk_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .push     (chk_push),
      .push_data({chk_bad, chk_channel, chk_first, chk_end, chk_time}),
      .full     (chk_full),
      .pop      (chk_pop),
      .pop_data (chk_head),
      .empty    (chk_empty),
      .count    (chk_count_fifo)
  );

  localparam [$clog2(DEC_DEPTH):0] DEC_HIGH = DEC_DEPTH[$clog2(DEC_DEPTH):0] - 2;

  assign beat_ready = (in_count < IN_FULL - 1'b1) & (dec_count_fifo < DEC_HIGH);

  // ---------------------------------------------------------------------------------------
  // PACKET CONTEXT
  // ---------------------------------------------------------------------------------------

  wire [ HFH_ACT_W-1:0] nx_action;
  wire [  HFH_CH_W-1:0] nx_channel;
  wire [ HFH_SEQ_W-1:0] nx_seq;
  wire [HFH_SKIP_W-1:0] nx_skip;
  wire [ HFH_CNT_W-1:0] nx_count;
  wire [HFH_PLEN_W-1:0] nx_plen;
  wire [HFH_POFF_W-1:0] nx_poff;
  wire [HFH_MOFF_W-1:0] nx_moff;
  wire [           3:0] nx_lenfmt;
  wire [           3:0] nx_seqw;
  wire [  HFH_TS_W-1:0] nx_time;
  wire [           2:0] nx_flags;
  wire                  nx_direct;
  reg  [ HFH_SEQ_W-1:0] nx_mask;

  assign {nx_action, nx_channel, nx_seq, nx_skip, nx_count, nx_plen, nx_poff, nx_moff,
          nx_lenfmt, nx_seqw, nx_time, nx_flags} = dec_next;
  assign nx_direct = (nx_action == HFH_ACT_DIRECT);

  always @* begin
    case (nx_seqw)
      4'd1: nx_mask = 64'h0000_0000_0000_00FF;
      4'd2: nx_mask = 64'h0000_0000_0000_FFFF;
      4'd3: nx_mask = 64'h0000_0000_00FF_FFFF;
      4'd4: nx_mask = 64'h0000_0000_FFFF_FFFF;
      4'd5: nx_mask = 64'h0000_00FF_FFFF_FFFF;
      4'd6: nx_mask = 64'h0000_FFFF_FFFF_FFFF;
      4'd7: nx_mask = 64'h00FF_FFFF_FFFF_FFFF;
      default: nx_mask = 64'hFFFF_FFFF_FFFF_FFFF;
    endcase
  end

  // ---------------------------------------------------------------------------------------
  // SPLITTER
  // ---------------------------------------------------------------------------------------

  wire [  CREDIT_W-1:0] space_beats;
  wire                  sb_space;
  wire                  resv_ok;
  wire                  lbuf_path_idle;
  wire [  CREDIT_W-1:0] lbuf_ram_count;

  // Window on the queue
  wire [    BNUM_W-1:0] beat_num;
  wire [           2:0] offset;
  wire [    BNUM_W-1:0] beat_dist;
  wire [    BNUM_W-1:0] avail;
  wire                  cur_here;
  wire                  next_here;
  wire                  cur_gone;
  wire                  next_gone;
  wire                  end_known;
  wire [    BNUM_W-1:0] end_beats;
  wire [     PTR_W-1:0] end_pos;
  wire [HFH_DATA_W-1:0] cur_data;
  wire [   STAMP_W-1:0] cur_stamp;
  wire [HFH_DATA_W-1:0] next_data;
  reg  [HFH_DATA_W-1:0] shifted;
  wire [    BNUM_W-1:0] behind;  // beats wholly before the pointer
  wire                  new_here;
  wire [    BNUM_W-1:0] queued;
  wire                  cur_new;
  wire                  next_new;

  // The beat arriving in this cycle is used at once when it belongs to the packet being
  // split. It still enters the queue and may be popped in the same cycle.
  assign beat_num = ptr_q[PTR_W-1:3];
  assign offset = ptr_q[2:0];
  assign beat_dist = beat_num - head_q;
  assign new_here = beat_store & ~side_valid & ~beats_done_q;
  assign queued = beats_done_q ? {BNUM_W{1'b0}} :
      side_valid ? (side_beats - head_q) : {{(BNUM_W - IN_ADDR_W - 1) {1'b0}}, in_count};
  assign avail = queued + {{(BNUM_W - 1) {1'b0}}, new_here};
  assign cur_here = (beat_dist < avail);
  assign next_here = (beat_dist + 1'b1 < avail);
  assign cur_new = new_here & (beat_dist == queued);
  assign next_new = new_here & (beat_dist + 1'b1 == queued);
  // The packet's end is known once its last beat is queued, or from the last beat arriving
  // now. Bytes past the last beat's TKEEP are not part of the frame.
  assign end_known = ~beats_done_q & (side_valid | (new_here & beat_last));
  assign end_beats = side_valid ? side_beats : w_beats;
  assign end_pos = side_valid ? side_end : w_end;
  assign cur_gone = beats_done_q | (end_known & (beat_num >= end_beats));
  assign next_gone = beats_done_q | (end_known & (beat_num + 1'b1 >= end_beats));
  assign read_offset = beat_dist[IN_ADDR_W-1:0];
  assign cur_data = ~cur_here ? {HFH_DATA_W{1'b0}} : cur_new ? beat_data : queue_cur;
  assign cur_stamp = (~cur_here | cur_new) ? now : queue_stamp;
  assign next_data = ~next_here ? {HFH_DATA_W{1'b0}} : next_new ? beat_data : queue_next;
  assign behind = cur_here ? beat_dist : avail;

  // BYTE SHIFT
  always @* begin
    case (offset)
      3'd0: shifted = cur_data;
      3'd1: shifted = {next_data[7:0], cur_data[63:8]};
      3'd2: shifted = {next_data[15:0], cur_data[63:16]};
      3'd3: shifted = {next_data[23:0], cur_data[63:24]};
      3'd4: shifted = {next_data[31:0], cur_data[63:32]};
      3'd5: shifted = {next_data[39:0], cur_data[63:40]};
      3'd6: shifted = {next_data[47:0], cur_data[63:48]};
      default: shifted = {next_data[55:0], cur_data[63:56]};
    endcase
  end

  // LENGTH FIELD
  // The raw field is compared with limits taken from registers, so no adder follows the
  // byte select before the admission decision.
  wire        [        15:0] field;
  wire        [         1:0] field_w;
  wire        [         1:0] len_adj;  // added to the field to give the message length
  wire                       field_next;
  wire        [   PTR_W-1:0] pay_left;
  wire        [     PTR_W:0] frame_left;
  wire        [   PTR_W-1:0] pay_limit;
  wire        [     PTR_W:0] frame_limit;
  wire        [CREDIT_W-1:0] space_now;
  wire        [CREDIT_W+2:0] space_limit;
  wire        [         3:0] last_limit;
  wire signed [         4:0] next_limit;
  wire                       no_field;
  wire                       field_here;
  wire                       field_gone;
  wire        [   LEN_W-1:0] msg_len;
  wire        [   PTR_W-1:0] ptr_adj;
  wire        [   PTR_W-1:0] ptr_after_msg;
  wire                       len_short;
  wire                       len_bad;
  wire                       fits;
  wire                       first_last;
  wire                       first_next;

  assign field_w = len_two_q ? 2'd2 : 2'd1;
  assign len_adj = len_incl_q ? 2'd0 : field_w;
  assign field = len_two_q ? (len_le_q ? shifted[15:0] : {shifted[7:0], shifted[15:8]}) :
      {8'd0, shifted[7:0]};
  assign field_next = len_two_q & (offset == 3'd7);
  assign pay_left = end_q - ptr_q;
  assign frame_left = {1'b0, end_pos} - {1'b0, ptr_q};
  assign pay_limit = pay_left - {{(PTR_W - 2) {1'b0}}, len_adj};
  assign frame_limit = frame_left - {{(PTR_W - 1) {1'b0}}, len_adj};
  assign space_now = space_beats;
  assign space_limit = {space_now, 3'b000} - {{(CREDIT_W + 1) {1'b0}}, len_adj};
  assign last_limit = 4'd8 - {2'b00, len_adj};
  assign next_limit = 5'sd8 - $signed({2'b00, offset}) - $signed({3'b000, len_adj});
  assign no_field = (pay_left < {{(PTR_W - 2) {1'b0}}, field_w});
  assign field_here = cur_here & (~field_next | next_here);
  assign field_gone = beats_done_q | (end_known & (frame_left[PTR_W] |
      (frame_left < {{(PTR_W - 1) {1'b0}}, field_w})));
  assign len_short = len_incl_q & (field < {14'd0, field_w});
  assign len_bad = len_short | ({1'b0, field} > {{(LEN_W - PTR_W) {1'b0}}, pay_limit}) |
      (end_known & ({1'b0, field} > {{(LEN_W - PTR_W - 1) {1'b0}}, frame_limit}));
  assign fits = resv_q & sb_space & (space_now != {CREDIT_W{1'b0}}) &
      ({1'b0, field} <= {{(LEN_W - CREDIT_W - 3) {1'b0}}, space_limit});
  assign first_last = (field <= {12'd0, last_limit});
  assign first_next = (offset != 3'd0) &
      ((next_limit < 5'sd0) | ({1'b0, field} > {13'd0, next_limit[3:0]}));

  // Lengths for the register updates only
  assign msg_len = {1'b0, field} + {{(LEN_W - 2) {1'b0}}, len_adj};
  assign ptr_adj = ptr_q + {{(PTR_W - 2) {1'b0}}, len_adj};
  assign ptr_after_msg = ptr_adj + field[PTR_W-1:0];

  // BEAT OF A MESSAGE
  wire                  cont_last;
  wire [           3:0] cont_bytes;
  wire                  cont_next;
  wire [           3:0] first_bytes;
  wire [           3:0] beat_bytes;
  wire                  beat_is_last;
  wire                  need_next;
  wire                  bytes_ok;
  wire                  bytes_lost;
  reg  [HFH_KEEP_W-1:0] out_keep;
  reg  [HFH_KEEP_W-1:0] frame_mask;
  wire [HFH_DATA_W-1:0] out_data;

  assign cont_last = (rem_q <= 17'd8);
  assign cont_bytes = cont_last ? rem_q[3:0] : 4'd8;
  assign cont_next = ({1'b0, offset} + cont_bytes) > 4'd8;
  assign first_bytes = first_last ? (field[3:0] + {2'b00, len_adj}) : 4'd8;
  assign beat_is_last = in_msg_q ? cont_last : first_last;
  assign beat_bytes = in_msg_q ? cont_bytes : first_bytes;
  assign need_next = in_msg_q ? cont_next : first_next;
  assign bytes_ok = (cur_here | cur_gone) & (~need_next | next_here | next_gone);
  assign bytes_lost = beats_done_q | (end_known & (frame_left[PTR_W] |
      (frame_left < {{(PTR_W - 3) {1'b0}}, beat_bytes})));

  // Bytes past the frame's end are sent as zero.
  always @* begin
    frame_mask = {HFH_KEEP_W{1'b1}};
    if (beats_done_q | (end_known & frame_left[PTR_W])) begin
      frame_mask = {HFH_KEEP_W{1'b0}};
    end else if (end_known & (frame_left < 13'd8)) begin
      case (frame_left[2:0])
        3'd1: frame_mask = 8'h01;
        3'd2: frame_mask = 8'h03;
        3'd3: frame_mask = 8'h07;
        3'd4: frame_mask = 8'h0F;
        3'd5: frame_mask = 8'h1F;
        3'd6: frame_mask = 8'h3F;
        3'd7: frame_mask = 8'h7F;
        default: frame_mask = 8'h00;
      endcase
    end
  end

  genvar m;
  generate
    for (m = 0; m < HFH_KEEP_W; m = m + 1) begin : g_mask
      assign out_data[m*8+:8] = shifted[m*8+:8] & {8{frame_mask[m]}};
    end
  endgenerate

  always @* begin
    case (beat_bytes)
      4'd1: out_keep = 8'h01;
      4'd2: out_keep = 8'h03;
      4'd3: out_keep = 8'h07;
      4'd4: out_keep = 8'h0F;
      4'd5: out_keep = 8'h1F;
      4'd6: out_keep = 8'h3F;
      4'd7: out_keep = 8'h7F;
      default: out_keep = 8'hFF;
    endcase
  end

  reg  [           MARK_W-1:0] written_q;
  reg  [           MARK_W-1:0] sent_q;
  reg                          done_valid_q;
  reg  [         HFH_CH_W-1:0] done_channel_q;
  reg                          ev_overflow_q;
  reg                          ev_malformed_q;
  wire [          TOKEN_W-1:0] token_head;
  wire                         token_empty;
  wire [           MARK_W-1:0] token_mark;
  wire [         HFH_CH_W-1:0] token_channel;
  wire [$clog2(TOKEN_DEPTH):0] token_count;

  // STEP
  wire                         in_high;
  wire                         step_msgs;
  wire                         cont_beat;
  wire                         at_start;
  wire                         start_end;
  wire                         start_cut_overflow;
  wire                         start_cut_malformed;
  wire                         start_skip;
  wire                         field_good;
  wire                         start_deliver;
  wire                         start_no_room;
  wire                         start_admit;
  wire                         cut_trunc;
  wire                         emit;
  wire                         chk_step;
  wire                         cancel_emit;
  wire                         resv_take;
  wire                         resv_release;
  wire                         token_push;
  wire                         token_full;
  wire                         token_retire;
  wire                         direct_done;
  wire                         finish_ready;
  wire [   HFH_OUT_USER_W-1:0] new_user;
  wire [        HFH_SEQ_W-1:0] seq_next;
  wire [        HFH_SEQ_W-1:0] seq_now;
  reg                          admit_q;

  assign flushing = quiesce & ~in_msg_q;
  assign step_msgs = ctx_valid_q & ~msgs_done_q;
  assign cont_beat = step_msgs & in_msg_q & bytes_ok;
  assign at_start = step_msgs & ~in_msg_q & ~flushing;

  // Backlog counts queued beats beyond those the pointer has passed.
  assign in_high = (STALL_EN == 0) &
      ((in_count + {{IN_ADDR_W{1'b0}}, new_here} - behind[IN_ADDR_W:0]) >= IN_HIGH_COUNT);

  assign start_end = at_start & (left_q == {HFH_CNT_W{1'b0}});
  assign start_cut_overflow = at_start & ~start_end & in_high;
  assign start_cut_malformed = at_start & ~start_end & ~in_high &
      (no_field | ((field_here | field_gone) & (field_gone | len_bad)));
  assign field_good = ~no_field & field_here & ~field_gone & ~len_bad;
  assign start_skip = at_start & ~start_end & ~in_high & field_good &
      (skip_q != {HFH_SKIP_W{1'b0}});
  assign start_deliver = at_start & ~start_end & ~in_high & field_good &
      (skip_q == {HFH_SKIP_W{1'b0}});
  assign start_no_room = start_deliver & ~fits & ((STALL_EN == 0) | (~resv_q & ~resv_wait_q));
  assign start_admit = start_deliver & fits & bytes_ok;
  assign cut_trunc = cont_beat & beat_is_last & (trunc_q | bytes_lost);
  assign emit = cont_beat | start_admit;

  // Sideband of a new message
  // The sequence steps in the cycle after an admission, so the wide sequence registers are
  // enabled by a register and not by the admission decision.
  assign seq_next = (seq_q + 1'b1) & seq_mask_q;
  assign seq_now = admit_q ? seq_next : seq_q;
  assign new_user = {
    flag_pending[1] | (first_q & flags_q[1]),
    1'b0,
    flag_pending[0] | (first_q & flags_q[0]),
    flags_q[2],
    time_q,
    seq_now,
    chan_q
  };

  // CHECK AND CANCEL
  assign chk_step = ctx_valid_q & msgs_done_q & ~chk_done_q & ~chk_empty & ~flushing;
  assign chk_pop = chk_step | (flushing & ~chk_empty);
  assign cancel_emit = chk_step & chk_head[CHK_W-1] & resv_q;
  assign resv_release = chk_step & ~chk_head[CHK_W-1] & resv_q;
  assign resv_take = ctx_load & nx_direct & resv_ok;

  // FINISH
  assign token_retire = ~token_empty & (sent_q == token_mark);
  assign finish_ready = ctx_valid_q & msgs_done_q & beats_done_q & chk_done_q & ~flushing;
  assign token_push = finish_ready & direct_q & wrote_q & ~token_full;
  assign direct_done = finish_ready & direct_q & ~wrote_q & ~token_retire;
  assign finish = finish_ready & (~direct_q | token_push | direct_done);

  // QUEUE POPS
  // A beat is popped once the pointer has passed it, one cycle after its last byte was used,
  // which keeps the pop count off the admission path.
  always @* begin
    pop_count = {(IN_ADDR_W + 1) {1'b0}};
    if (ctx_valid_q & ~beats_done_q & ~flushing) begin
      if (msgs_done_q) begin
        pop_count = avail[IN_ADDR_W:0];
      end else begin
        pop_count = behind[IN_ADDR_W:0];
      end
    end
  end

  assign side_pop = ctx_valid_q & ~beats_done_q & ~flushing & side_valid &
      (head_q + {{(BNUM_W - IN_ADDR_W - 1) {1'b0}}, pop_count} == side_beats);

  // PENDING CHANNEL FLAGS
  assign flag_channel = chan_q;
  assign flag_write_channel = chan_q;

  always @* begin
    flag_write = 1'b0;
    flag_keep  = 2'b11;
    flag_set   = 2'b00;
    if (start_admit) begin
      flag_write = 1'b1;
      flag_keep  = 2'b00;
    end else if (start_cut_overflow | start_cut_malformed | start_no_room | cut_trunc) begin
      flag_write = 1'b1;
      flag_set   = {first_q & flags_q[1], 1'b1};
    end else if (start_end & direct_q & first_q) begin
      flag_write = 1'b1;
      flag_set   = flags_q[1:0];
    end else if (chk_step & chk_head[CHK_W-1]) begin
      flag_write = 1'b1;
      flag_keep  = 2'b00;
      flag_set   = snap_q;
    end
  end

  // CONTEXT REGISTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_valid_q  <= 1'b0;
      direct_q     <= 1'b0;
      msgs_done_q  <= 1'b0;
      beats_done_q <= 1'b0;
      chk_done_q   <= 1'b0;
      in_msg_q     <= 1'b0;
      first_q      <= 1'b0;
      wrote_q      <= 1'b0;
      resv_q       <= 1'b0;
      resv_wait_q  <= 1'b0;
      snap_wait_q  <= 1'b0;
      trunc_q      <= 1'b0;
      head_q       <= {BNUM_W{1'b0}};
      left_q       <= {HFH_CNT_W{1'b0}};
      skip_q       <= {HFH_SKIP_W{1'b0}};
      ptr_q        <= {PTR_W{1'b0}};
      rem_q        <= {LEN_W{1'b0}};
    end else if (clear | flushing) begin
      ctx_valid_q  <= 1'b0;
      direct_q     <= 1'b0;
      msgs_done_q  <= 1'b0;
      beats_done_q <= 1'b0;
      chk_done_q   <= 1'b0;
      in_msg_q     <= 1'b0;
      first_q      <= 1'b0;
      wrote_q      <= 1'b0;
      resv_q       <= 1'b0;
      resv_wait_q  <= 1'b0;
      snap_wait_q  <= 1'b0;
      trunc_q      <= 1'b0;
      head_q       <= {BNUM_W{1'b0}};
      left_q       <= {HFH_CNT_W{1'b0}};
      skip_q       <= {HFH_SKIP_W{1'b0}};
      ptr_q        <= {PTR_W{1'b0}};
      rem_q        <= {LEN_W{1'b0}};
    end else if (ctx_load) begin
      ctx_valid_q <= 1'b1;
      direct_q <= nx_direct;
      msgs_done_q <= ~nx_direct;
      beats_done_q <= 1'b0;
      chk_done_q <= ~nx_direct;
      in_msg_q <= 1'b0;
      first_q <= 1'b1;
      wrote_q <= 1'b0;
      resv_q <= resv_take;
      resv_wait_q <= nx_direct & ~resv_ok & (STALL_EN != 0);
      snap_wait_q <= nx_direct;
      trunc_q <= 1'b0;
      head_q <= {BNUM_W{1'b0}};
      left_q <= nx_count;
      skip_q <= nx_skip;
      ptr_q <= {{(PTR_W - HFH_POFF_W) {1'b0}}, nx_poff} + {{(PTR_W - HFH_MOFF_W) {1'b0}}, nx_moff};
      rem_q <= {LEN_W{1'b0}};
    end else begin
      if (finish) begin
        ctx_valid_q <= 1'b0;
      end

      // Queue head
      if (side_pop) begin
        beats_done_q <= 1'b1;
        head_q       <= {BNUM_W{1'b0}};
      end else begin
        head_q <= head_q + {{(BNUM_W - IN_ADDR_W - 1) {1'b0}}, pop_count};
      end

      // Cancel space on the stalling lanes
      if (resv_wait_q & resv_ok) begin
        resv_q      <= 1'b1;
        resv_wait_q <= 1'b0;
      end

      if (snap_wait_q) begin
        snap_wait_q <= 1'b0;
      end

      // Messages
      if (start_end | start_cut_overflow | start_cut_malformed | start_no_room | cut_trunc) begin
        msgs_done_q <= 1'b1;
      end
      if (start_skip) begin
        ptr_q  <= ptr_after_msg;
        skip_q <= skip_q - 1'b1;
        left_q <= left_q - 1'b1;
      end
      if (cont_beat) begin
        ptr_q <= ptr_q + (cont_last ? rem_q[PTR_W-1:0] : 12'd8);
        rem_q <= rem_q - 17'd8;
      end
      if (start_admit) begin
        ptr_q <= first_last ? ptr_after_msg : ptr_q + 12'd8;
        rem_q <= msg_len - 17'd8;
      end
      if (emit) begin
        in_msg_q <= ~beat_is_last;
        wrote_q  <= 1'b1;
        trunc_q  <= ~beat_is_last & (trunc_q | bytes_lost);
      end
      if (start_admit) begin
        left_q  <= left_q - 1'b1;
        first_q <= 1'b0;
      end

      // Check
      if (chk_step) begin
        chk_done_q <= 1'b1;
        if (cancel_emit) begin
          wrote_q <= 1'b1;
        end
        if (resv_release) begin
          resv_q <= 1'b0;
        end
      end
    end
  end

  // Data registers without reset, written with the context
  reg [HFH_OUT_USER_W-1:0] user_q;

  always @(posedge clk) begin
    if (ctx_load) begin
      chan_q <= nx_channel;
      seq_q <= nx_seq;
      seq_mask_q <= nx_mask;
      end_q <= {{(PTR_W - HFH_POFF_W) {1'b0}}, nx_poff} + {{(PTR_W - HFH_PLEN_W) {1'b0}}, nx_plen};
      time_q <= nx_time;
      flags_q <= nx_flags;
      len_two_q <= (nx_lenfmt[1:0] == 2'd2);
      len_le_q <= nx_lenfmt[2];
      len_incl_q <= nx_lenfmt[3];
    end else if (admit_q) begin
      seq_q <= seq_next;
    end
    if (snap_wait_q) begin
      snap_q <= flag_pending;
    end
    if (at_start) begin
      user_q <= new_user;
    end
  end

  // ---------------------------------------------------------------------------------------
  // LANE BUFFER
  // ---------------------------------------------------------------------------------------

  // Credits for an admitted message are taken in the next cycle, when its beat count is
  // known from a register. The buffer subtracts the pending count from the space it offers.
  reg  [   LEN_W-1:0] admit_len_q;
  wire [CREDIT_W-1:0] admit_beats;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admit_q <= 1'b0;
    end else if (clear) begin
      admit_q <= 1'b0;
    end else begin
      admit_q <= start_admit;
    end
  end

  always @(posedge clk) begin
    if (at_start) begin
      admit_len_q <= msg_len;
    end
  end

  assign admit_beats = admit_len_q[CREDIT_W+2:3] +
      {{(CREDIT_W - 1) {1'b0}}, (admit_len_q[2:0] != 3'd0)};

  wire [HFH_OUT_USER_W-1:0] cancel_user;
  wire [    HFH_DATA_W-1:0] wr_data;
  wire [    HFH_KEEP_W-1:0] wr_keep;
  wire                      wr_last;
  wire [HFH_OUT_USER_W-1:0] wr_user;
  wire                      wr_valid;
  wire [      HFH_CH_W-1:0] cancel_channel;
  wire [     HFH_SEQ_W-1:0] cancel_first;
  wire [     HFH_SEQ_W-1:0] cancel_end;
  wire [      HFH_TS_W-1:0] cancel_time;

  assign {cancel_channel, cancel_first, cancel_end, cancel_time} = chk_head[CHK_W-2:0];
  assign cancel_user = {1'b0, 1'b1, 1'b0, 1'b0, cancel_time, cancel_first, cancel_channel};
  assign wr_valid = emit | cancel_emit;
  assign wr_data = emit ? out_data : cancel_end;
  assign wr_keep = emit ? out_keep : 8'hFF;
  assign wr_last = emit ? beat_is_last : 1'b1;
  assign wr_user = cancel_emit ? cancel_user : in_msg_q ? user_q : new_user;

  hfh_msg_lbuf #(
      .BUF_DEPTH  (BUF_DEPTH),
      .BUF_ADDR_W (BUF_ADDR_W),
      .SB_DEPTH   (SB_DEPTH),
      .SB_ADDR_W  (SB_ADDR_W),
      .HEAD_DEPTH (HEAD_DEPTH),
      .HEAD_ADDR_W(HEAD_ADDR_W)
  ) u_lbuf (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .resv_take   (resv_take | (resv_wait_q & resv_ok)),
      .resv_release(resv_release),
      .admit       (admit_q),
      .admit_beats (admit_beats),
      .space_beats (space_beats),
      .sb_space    (sb_space),
      .resv_ok     (resv_ok),
      .wr_valid    (wr_valid),
      .wr_data     (wr_data),
      .wr_keep     (wr_keep),
      .wr_last     (wr_last),
      .wr_user     (wr_user),
      .wr_stamp    (emit ? cur_stamp : now),
      .head_valid  (head_valid),
      .head_data   (head_data),
      .head_stamp  (head_stamp),
      .head_pop    (head_pop),
      .fast_valid  (fast_valid),
      .ram_count   (lbuf_ram_count),
      .path_idle   (lbuf_path_idle)
  );

  // ---------------------------------------------------------------------------------------
  // DONE TOKENS
  // ---------------------------------------------------------------------------------------

  assign {token_channel, token_mark} = token_head;

  hfh_fifo #(
      .WIDTH(TOKEN_W),
      .DEPTH(TOKEN_DEPTH)
  ) u_tokens (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .push     (token_push),
      .push_data({chan_q, written_q}),
      .full     (token_full),
      .pop      (token_retire),
      .pop_data (token_head),
      .empty    (token_empty),
      .count    (token_count)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q      <= {MARK_W{1'b0}};
      sent_q         <= {MARK_W{1'b0}};
      done_valid_q   <= 1'b0;
      done_channel_q <= {HFH_CH_W{1'b0}};
      ev_overflow_q  <= 1'b0;
      ev_malformed_q <= 1'b0;
    end else if (clear) begin
      written_q      <= {MARK_W{1'b0}};
      sent_q         <= {MARK_W{1'b0}};
      done_valid_q   <= 1'b0;
      done_channel_q <= {HFH_CH_W{1'b0}};
      ev_overflow_q  <= 1'b0;
      ev_malformed_q <= 1'b0;
    end else begin
      written_q      <= written_q + {{(MARK_W - 1) {1'b0}}, wr_valid};
      sent_q         <= sent_q + {{(MARK_W - 1) {1'b0}}, beat_sent};
      done_valid_q   <= token_retire | direct_done;
      done_channel_q <= token_retire ? token_channel : chan_q;
      ev_overflow_q  <= start_cut_overflow | start_no_room;
      ev_malformed_q <= start_cut_malformed | cut_trunc;
    end
  end

  assign done_valid   = done_valid_q;
  assign done_channel = done_channel_q;
  assign ev_overflow  = ev_overflow_q;
  assign ev_malformed = ev_malformed_q;
  assign in_dropped   = beat_drop;

  wire unused_lane = beat_first ^ dec_full ^ chk_full ^ (^chk_count_fifo) ^ (^token_count) ^
      lbuf_path_idle ^ (^lbuf_ram_count) ^
      (^admit_len_q[LEN_W-1:CREDIT_W+3]) ^
      (^next_data[HFH_DATA_W-1:HFH_DATA_W-8]) ^ (^behind[BNUM_W-1:IN_ADDR_W+1]);

endmodule
