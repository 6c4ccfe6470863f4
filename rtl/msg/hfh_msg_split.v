// Splitter of a lane: packet context, byte window and the step taken in each cycle.

module hfh_msg_split (
    clk,
    rst_n,
    clear,
    quiesce,
    now,
    beat_data,
    beat_last,
    beat_store,
    in_count,
    read_offset,
    queue_cur,
    queue_next,
    queue_stamp,
    side_valid,
    side_beats,
    side_end,
    side_pop,
    w_beats,
    w_end,
    pop_count,
    flushing,
    chk_flush,
    holding,
    ctx_free,
    ctx_load,
    nx_direct,
    nx_follow,
    nx_channel,
    nx_seq,
    nx_mask,
    nx_skip,
    nx_count,
    nx_plen,
    nx_poff,
    nx_moff,
    nx_lenfmt,
    nx_time,
    nx_flags,
    chk_pop,
    chk_empty,
    chk_head_bad,
    cancel_channel,
    cancel_first,
    cancel_end,
    cancel_time,
    ctx_channel,
    flag_pending,
    flag_write,
    flag_keep,
    flag_set,
    space_beats,
    resv_ok,
    resv_take,
    resv_release,
    buf_admit,
    buf_admit_beats,
    wr_valid,
    wr_data,
    wr_keep,
    wr_last,
    wr_user,
    wr_stamp,
    token_push,
    token_full,
    token_room,
    direct_done,
    overflow,
    malformed,
    admit_end,
    admit_divert_now,
    admit_follow_now,
    admit_index_now
);

  `include "hfh_defs.vh"

  parameter integer STALL_EN = 0;  // 1: backpressure the beats, wait for buffer space
  parameter integer IN_ADDR_W = 4;
  parameter integer IN_HIGH = 12;
  parameter integer BUF_ADDR_W = 9;

  localparam STAMP_W = 5;  // arrival cycle, modulo 32, for the scheduler's age order
  localparam PTR_W = 12;  // byte position in the packet's beats, poff + payload offset
  localparam BNUM_W = PTR_W - 3;  // beat number in the packet
  localparam LEN_W = 17;  // message length, field plus its own width
  localparam CREDIT_W = BUF_ADDR_W + 1;
  localparam [IN_ADDR_W:0] IN_HIGH_COUNT = IN_HIGH[IN_ADDR_W:0];

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire quiesce;
  input wire [STAMP_W-1:0] now;

  input wire [HFH_DATA_W-1:0] beat_data;
  input wire beat_last;
  input wire beat_store;

  input wire [IN_ADDR_W:0] in_count;
  output wire [IN_ADDR_W-1:0] read_offset;
  input wire [HFH_DATA_W-1:0] queue_cur;
  input wire [HFH_DATA_W-1:0] queue_next;
  input wire [STAMP_W-1:0] queue_stamp;
  input wire side_valid;
  input wire [BNUM_W-1:0] side_beats;
  input wire [PTR_W-1:0] side_end;
  output wire side_pop;
  input wire [BNUM_W-1:0] w_beats;
  input wire [PTR_W-1:0] w_end;
  output reg [IN_ADDR_W:0] pop_count;
  output wire flushing;
  output wire chk_flush;
  output wire holding;

  output wire ctx_free;
  input wire ctx_load;
  input wire nx_direct;
  input wire nx_follow;
  input wire [HFH_CH_W-1:0] nx_channel;
  input wire [HFH_SEQ_W-1:0] nx_seq;
  input wire [HFH_SEQ_W-1:0] nx_mask;
  input wire [HFH_SKIP_W-1:0] nx_skip;
  input wire [HFH_CNT_W-1:0] nx_count;
  input wire [HFH_PLEN_W-1:0] nx_plen;
  input wire [HFH_POFF_W-1:0] nx_poff;
  input wire [HFH_MOFF_W-1:0] nx_moff;
  input wire [3:0] nx_lenfmt;
  input wire [HFH_TS_W-1:0] nx_time;
  input wire [2:0] nx_flags;

  output wire chk_pop;
  input wire chk_empty;
  input wire chk_head_bad;
  input wire [HFH_CH_W-1:0] cancel_channel;
  input wire [HFH_SEQ_W-1:0] cancel_first;
  input wire [HFH_SEQ_W-1:0] cancel_end;
  input wire [HFH_TS_W-1:0] cancel_time;

  output wire [HFH_CH_W-1:0] ctx_channel;
  input wire [1:0] flag_pending;  // {session, gap} of ctx_channel
  output reg flag_write;
  output reg [1:0] flag_keep;
  output reg [1:0] flag_set;

  input wire [CREDIT_W-1:0] space_beats;
  input wire resv_ok;
  output wire resv_take;
  output wire resv_release;
  output reg buf_admit;
  output wire [CREDIT_W-1:0] buf_admit_beats;
  output wire wr_valid;
  output wire [HFH_DATA_W-1:0] wr_data;
  output wire [HFH_KEEP_W-1:0] wr_keep;
  output wire wr_last;
  output wire [HFH_OUT_USER_W-1:0] wr_user;
  output wire [STAMP_W-1:0] wr_stamp;

  output wire token_push;
  input wire token_full;
  input wire token_room;
  output wire direct_done;
  output wire overflow;
  output wire malformed;
  output wire admit_end;
  output wire admit_divert_now;
  output wire admit_follow_now;
  output wire [HFH_CNT_W-1:0] admit_index_now;

  // ---------------------------------------------------------------------------------------
  // CONTEXT
  // ---------------------------------------------------------------------------------------

  reg                   ctx_valid_q;
  reg                   direct_q;
  reg  [  HFH_CH_W-1:0] chan_q;
  reg  [ HFH_SEQ_W-1:0] seq_q;  // sequence of the next delivered message
  reg  [ HFH_SEQ_W-1:0] seq_mask_q;
  reg  [HFH_SKIP_W-1:0] skip_q;
  reg  [ HFH_CNT_W-1:0] left_q;  // messages still to parse
  reg  [ HFH_CNT_W-1:0] count_q;
  reg  [     PTR_W-1:0] ptr_q;
  reg  [     PTR_W-1:0] end_q;  // position just past the venue payload
  reg  [  HFH_TS_W-1:0] time_q;
  reg  [           2:0] flags_q;
  reg                   len_two_q;
  reg                   len_le_q;
  reg                   len_incl_q;
  reg  [    BNUM_W-1:0] head_q;  // beat number at the head of the queue
  reg                   msgs_done_q;
  reg                   beats_done_q;
  reg                   chk_done_q;
  reg                   in_msg_q;
  reg  [     LEN_W-1:0] rem_q;  // bytes left in the message being sent
  reg                   first_q;  // no message delivered yet
  reg                   wrote_q;  // a beat of the packet entered the buffer
  reg                   resv_q;  // cancel space held
  reg                   resv_wait_q;
  reg                   snap_wait_q;
  reg  [           1:0] snap_q;  // channel flags before the packet
  reg                   trunc_q;  // the frame ended inside the message being sent
  reg                   follow_q;  // a follow packet was loaded, its report is due

  wire                  finish;

  assign ctx_free = ~ctx_valid_q | finish;
  assign ctx_channel = chan_q;

  // ---------------------------------------------------------------------------------------
  // WINDOW
  // ---------------------------------------------------------------------------------------

  wire [    BNUM_W-1:0] avail;
  wire [    BNUM_W-1:0] behind;
  wire [   IN_ADDR_W:0] backlog_old;
  wire [   IN_ADDR_W:0] backlog_new;
  wire                  new_here;
  wire [   STAMP_W-1:0] cur_stamp;
  wire                  no_field;
  wire                  field_here;
  wire                  field_gone;
  wire                  len_bad;
  wire                  fits;
  wire                  first_last;
  wire [     LEN_W-1:0] msg_len;
  wire [     PTR_W-1:0] ptr_after_msg;
  wire                  cont_last;
  wire                  beat_is_last;
  wire                  bytes_ok;
  wire                  bytes_lost;
  wire [HFH_DATA_W-1:0] out_data;
  wire [HFH_KEEP_W-1:0] out_keep;

  hfh_msg_window #(
      .IN_ADDR_W (IN_ADDR_W),
      .BUF_ADDR_W(BUF_ADDR_W)
  ) u_window (
      .now          (now),
      .beat_data    (beat_data),
      .beat_last    (beat_last),
      .beat_store   (beat_store),
      .in_count     (in_count),
      .read_offset  (read_offset),
      .queue_cur    (queue_cur),
      .queue_next   (queue_next),
      .queue_stamp  (queue_stamp),
      .side_valid   (side_valid),
      .side_beats   (side_beats),
      .side_end     (side_end),
      .w_beats      (w_beats),
      .w_end        (w_end),
      .ptr_q        (ptr_q),
      .end_q        (end_q),
      .head_q       (head_q),
      .rem_q        (rem_q),
      .beats_done_q (beats_done_q),
      .in_msg_q     (in_msg_q),
      .resv_q       (resv_q),
      .len_two_q    (len_two_q),
      .len_le_q     (len_le_q),
      .len_incl_q   (len_incl_q),
      .space_beats  (space_beats),
      .avail        (avail),
      .behind       (behind),
      .backlog_old  (backlog_old),
      .backlog_new  (backlog_new),
      .new_here     (new_here),
      .cur_stamp    (cur_stamp),
      .no_field     (no_field),
      .field_here   (field_here),
      .field_gone   (field_gone),
      .len_bad      (len_bad),
      .fits         (fits),
      .first_last   (first_last),
      .msg_len      (msg_len),
      .ptr_after_msg(ptr_after_msg),
      .cont_last    (cont_last),
      .beat_is_last (beat_is_last),
      .bytes_ok     (bytes_ok),
      .bytes_lost   (bytes_lost),
      .out_data     (out_data),
      .out_keep     (out_keep)
  );

  // STEP
  wire                      in_high;
  wire                      step_msgs;
  wire                      cont_beat;
  wire                      at_start;
  wire                      start_end;
  wire                      start_cut_overflow;
  wire                      start_cut_malformed;
  wire                      start_skip;
  wire                      field_good;
  wire                      start_deliver;
  wire                      start_no_room;
  wire                      start_admit;
  wire                      cut_trunc;
  wire                      emit;
  wire                      chk_step;
  wire                      cancel_emit;
  wire                      resv_load;
  wire                      finish_ready;
  wire [HFH_OUT_USER_W-1:0] new_user;
  wire [     HFH_SEQ_W-1:0] seq_next;
  wire [     HFH_SEQ_W-1:0] seq_now;

  assign flushing = quiesce & ~in_msg_q;

  // A direct packet that has written a beat keeps its context through a flush until its
  // check result arrives, so a bad check still sends its cancel record before the clear.
  // Its beats, later decisions and later check results are flushed meanwhile.
  assign holding = ctx_valid_q & direct_q & resv_q & wrote_q & ~chk_done_q;
  assign chk_flush = flushing & ~holding;
  assign step_msgs = ctx_valid_q & ~msgs_done_q;
  assign cont_beat = step_msgs & in_msg_q & bytes_ok;
  assign at_start = step_msgs & ~in_msg_q & ~flushing;

  // Backlog counts queued beats beyond those the pointer has passed. Both compares are made
  // before the arriving beat selects one.
  assign in_high = (STALL_EN == 0) &
      (new_here ? (backlog_new >= IN_HIGH_COUNT) : (backlog_old >= IN_HIGH_COUNT));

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
  assign seq_now = buf_admit ? seq_next : seq_q;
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
  assign chk_step = ~chk_empty &
      (flushing ? holding : (ctx_valid_q & msgs_done_q & ~chk_done_q));
  assign chk_pop = chk_step | (chk_flush & ~chk_empty);
  assign cancel_emit = chk_step & chk_head_bad & resv_q;
  assign resv_release = chk_step & ~chk_head_bad & resv_q;
  // A follow packet delivers nothing, so it holds no space for a cancel record. On lanes 0
  // to 3 the reservation also needs room in the done-token queue. A packet loaded without it
  // delivers nothing and needs no token, so its context never waits for the output and the
  // input queue keeps draining.
  assign resv_load = ctx_load & nx_direct & ~nx_follow & resv_ok & ((STALL_EN != 0) | token_room);
  assign resv_take = resv_load | (resv_wait_q & resv_ok);

  // FINISH
  assign finish_ready = ctx_valid_q & msgs_done_q & beats_done_q & chk_done_q & ~flushing;
  assign token_push = finish_ready & direct_q & wrote_q & ~token_full;
  assign direct_done = finish_ready & direct_q & ~wrote_q;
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
  always @* begin
    flag_write = 1'b0;
    flag_keep  = 2'b11;
    flag_set   = 2'b00;
    if (start_admit) begin
      flag_write = 1'b1;
      flag_keep  = 2'b00;
    end else if (start_cut_malformed | cut_trunc) begin
      flag_write = 1'b1;
      flag_set   = {first_q & flags_q[1], 1'b1};
    end else if (start_end & direct_q & first_q) begin
      flag_write = 1'b1;
      flag_set   = flags_q[1:0];
    end else if (chk_step & chk_head_bad) begin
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
      follow_q     <= 1'b0;
      head_q       <= {BNUM_W{1'b0}};
      left_q       <= {HFH_CNT_W{1'b0}};
      skip_q       <= {HFH_SKIP_W{1'b0}};
      ptr_q        <= {PTR_W{1'b0}};
      rem_q        <= {LEN_W{1'b0}};
    end else if (clear | chk_flush) begin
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
      follow_q     <= 1'b0;
      head_q       <= {BNUM_W{1'b0}};
      left_q       <= {HFH_CNT_W{1'b0}};
      skip_q       <= {HFH_SKIP_W{1'b0}};
      ptr_q        <= {PTR_W{1'b0}};
      rem_q        <= {LEN_W{1'b0}};
    end else if (ctx_load) begin
      ctx_valid_q <= 1'b1;
      direct_q <= nx_direct;
      msgs_done_q <= ~nx_direct | nx_follow;
      beats_done_q <= 1'b0;
      chk_done_q <= ~nx_direct;
      in_msg_q <= 1'b0;
      first_q <= 1'b1;
      wrote_q <= 1'b0;
      resv_q <= resv_load;
      resv_wait_q <= nx_direct & ~resv_ok & (STALL_EN != 0);
      snap_wait_q <= nx_direct;
      trunc_q <= 1'b0;
      follow_q <= nx_follow;
      head_q <= {BNUM_W{1'b0}};
      left_q <= nx_count;
      skip_q <= nx_skip;
      ptr_q <= {{(PTR_W - HFH_POFF_W) {1'b0}}, nx_poff} + {{(PTR_W - HFH_MOFF_W) {1'b0}}, nx_moff};
      rem_q <= {LEN_W{1'b0}};
    end else begin
      if (finish) begin
        ctx_valid_q <= 1'b0;
      end
      follow_q <= 1'b0;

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
      count_q <= nx_count;
      seq_q <= nx_seq;
      seq_mask_q <= nx_mask;
      end_q <= {{(PTR_W - HFH_POFF_W) {1'b0}}, nx_poff} + {{(PTR_W - HFH_PLEN_W) {1'b0}}, nx_plen};
      time_q <= nx_time;
      flags_q <= nx_flags;
      len_two_q <= (nx_lenfmt[1:0] == 2'd2);
      len_le_q <= nx_lenfmt[2];
      len_incl_q <= nx_lenfmt[3];
    end else if (buf_admit) begin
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
  // BUFFER WRITE
  // ---------------------------------------------------------------------------------------

  // Credits for an admitted message are taken in the next cycle, when its beat count is
  // known from a register. The buffer subtracts the pending count from the space it offers.
  reg [LEN_W-1:0] admit_len_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_admit <= 1'b0;
    end else if (clear) begin
      buf_admit <= 1'b0;
    end else begin
      buf_admit <= start_admit;
    end
  end

  always @(posedge clk) begin
    if (at_start) begin
      admit_len_q <= msg_len;
    end
  end

  assign buf_admit_beats = admit_len_q[CREDIT_W+2:3] +
      {{(CREDIT_W - 1) {1'b0}}, (admit_len_q[2:0] != 3'd0)};

  wire [HFH_OUT_USER_W-1:0] cancel_user;

  assign cancel_user = {1'b0, 1'b1, 1'b0, 1'b0, cancel_time, cancel_first, cancel_channel};
  assign wr_valid = emit | cancel_emit;
  assign wr_data = emit ? out_data : cancel_end;
  assign wr_keep = emit ? out_keep : 8'hFF;
  assign wr_last = emit ? beat_is_last : 1'b1;
  assign wr_user = cancel_emit ? cancel_user : in_msg_q ? user_q : new_user;

  assign wr_stamp = emit ? cur_stamp : now;

  // ---------------------------------------------------------------------------------------
  // REPORTS
  // ---------------------------------------------------------------------------------------

  // Admission of a direct packet ends at its last message or where it is cut. The index is
  // that of the first message not admitted, skipped messages included. A follow packet
  // reports in the cycle after its load, with its skip as the index.
  wire follow_end;

  assign follow_end = follow_q & ~flushing;
  assign admit_end = start_end | start_cut_overflow | start_cut_malformed | start_no_room |
      cut_trunc | follow_end;
  assign admit_divert_now = start_cut_overflow | start_no_room | follow_end;
  assign admit_follow_now = follow_end;
  assign admit_index_now = follow_q ? skip_q : count_q - left_q;
  assign overflow = start_cut_overflow | start_no_room | follow_end;
  assign malformed = start_cut_malformed | cut_trunc;

  wire unused_split = (^avail[BNUM_W-1:IN_ADDR_W+1]) ^ (^admit_len_q[LEN_W-1:CREDIT_W+3]) ^
      (^behind[BNUM_W-1:IN_ADDR_W+1]);

endmodule
