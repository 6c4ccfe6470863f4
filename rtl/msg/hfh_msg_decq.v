// Decision and check result queues of a lane, and the fields of the next packet.

module hfh_msg_decq (
    clk,
    rst_n,
    clear,
    flushing,
    chk_flush,
    ctx_free,
    ctx_load,
    in_count,
    beat_ready,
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
    nx_direct,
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
    nx_follow,
    mark_set,
    mark_channel,
    chan_clear_valid,
    chan_clear_channel,
    chk_pop,
    chk_empty,
    chk_head_bad,
    chk_head_channel,
    chk_head_first,
    chk_head_end,
    chk_head_time
);

  `include "hfh_defs.vh"

  parameter integer IN_DEPTH = 16;
  parameter integer IN_ADDR_W = 4;
  parameter integer DEC_DEPTH = 8;
  parameter integer MARKS_EN = 1;  // 1: keep diversion marks, lanes 0 to 3

  localparam DEC_W = HFH_ACT_W + HFH_CH_W + HFH_SEQ_W + HFH_SKIP_W + HFH_CNT_W + HFH_PLEN_W +
      HFH_POFF_W + HFH_MOFF_W + 4 + 4 + HFH_TS_W + 3 + 1;
  localparam CHK_W = 1 + HFH_CH_W + HFH_SEQ_W + HFH_SEQ_W + HFH_TS_W;
  localparam [IN_ADDR_W:0] IN_FULL = IN_DEPTH[IN_ADDR_W:0];

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire flushing;
  input wire chk_flush;  // flushing, except while a packet waits for its check result
  input wire ctx_free;  // the context takes a decision in this cycle if one is there
  output wire ctx_load;
  input wire [IN_ADDR_W:0] in_count;
  output wire beat_ready;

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

  output wire nx_direct;
  output wire [HFH_CH_W-1:0] nx_channel;
  output wire [HFH_SEQ_W-1:0] nx_seq;
  output reg [HFH_SEQ_W-1:0] nx_mask;
  output wire [HFH_SKIP_W-1:0] nx_skip;
  output wire [HFH_CNT_W-1:0] nx_count;
  output wire [HFH_PLEN_W-1:0] nx_plen;
  output wire [HFH_POFF_W-1:0] nx_poff;
  output wire [HFH_MOFF_W-1:0] nx_moff;
  output wire [3:0] nx_lenfmt;
  output wire [HFH_TS_W-1:0] nx_time;
  output wire [2:0] nx_flags;
  output wire nx_follow;  // direct, and its channel is marked with the same epoch

  input wire mark_set;  // the packet in the context was diverted
  input wire [HFH_CH_W-1:0] mark_channel;
  input wire chan_clear_valid;
  input wire [HFH_CH_W-1:0] chan_clear_channel;

  input wire chk_pop;
  output wire chk_empty;
  output wire chk_head_bad;
  output wire [HFH_CH_W-1:0] chk_head_channel;
  output wire [HFH_SEQ_W-1:0] chk_head_first;
  output wire [HFH_SEQ_W-1:0] chk_head_end;
  output wire [HFH_TS_W-1:0] chk_head_time;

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
  wire [$clog2(DEC_DEPTH):0] chk_count_fifo;
  wire                       chk_push;

  // DECISIONS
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
    dec_flags,
    dec_epoch
  };

  // A decision goes straight to the context when nothing waits ahead of it.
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

  // CHECK RESULTS
  assign chk_push = ~chk_flush & chk_valid;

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

  assign {chk_head_bad, chk_head_channel, chk_head_first, chk_head_end, chk_head_time} = chk_head;

  localparam [$clog2(DEC_DEPTH):0] DEC_HIGH = DEC_DEPTH[$clog2(DEC_DEPTH):0] - 2;

  assign beat_ready = (in_count < IN_FULL - 1'b1) & (dec_count_fifo < DEC_HIGH);

  // FIELDS OF THE NEXT PACKET
  wire [HFH_ACT_W-1:0] nx_action;
  wire [          3:0] nx_seqw;
  wire                 nx_epoch;

  assign {nx_action, nx_channel, nx_seq, nx_skip, nx_count, nx_plen, nx_poff, nx_moff,
          nx_lenfmt, nx_seqw, nx_time, nx_flags, nx_epoch} = dec_next;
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

  // DIVERSION MARKS
  // The mark is read when the decision is paired with its packet, so the lookup stays off
  // the splitter and output paths. A diversion sets the mark at its report, which is at
  // least one cycle before the next packet can load.
  generate
    if (MARKS_EN != 0) begin : g_marks
      reg  [HFH_CHANNELS-1:0] mark_valid_q;
      reg  [HFH_CHANNELS-1:0] mark_epoch_q;
      wire [HFH_CHANNELS-1:0] set_onehot;
      wire [HFH_CHANNELS-1:0] load_onehot;
      wire [HFH_CHANNELS-1:0] clear_onehot;
      reg                     epoch_q;  // epoch of the packet in the context
      wire                    look_valid;
      wire                    look_epoch;
      wire                    look_drop;

      assign look_valid = mark_valid_q[nx_channel];
      assign look_epoch = mark_epoch_q[nx_channel];
      assign nx_follow  = nx_direct & look_valid & (look_epoch == nx_epoch);
      assign look_drop  = ctx_load & look_valid & (look_epoch != nx_epoch);

      hfh_onehot #(
          .INDEX_W(HFH_CH_W),
          .WIDTH  (HFH_CHANNELS)
      ) u_set_onehot (
          .enable(mark_set),
          .index (mark_channel),
          .onehot(set_onehot)
      );

      hfh_onehot #(
          .INDEX_W(HFH_CH_W),
          .WIDTH  (HFH_CHANNELS)
      ) u_load_onehot (
          .enable(look_drop),
          .index (nx_channel),
          .onehot(load_onehot)
      );

      hfh_onehot #(
          .INDEX_W(HFH_CH_W),
          .WIDTH  (HFH_CHANNELS)
      ) u_clear_onehot (
          .enable(chan_clear_valid),
          .index (chan_clear_channel),
          .onehot(clear_onehot)
      );

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          mark_valid_q <= {HFH_CHANNELS{1'b0}};
          mark_epoch_q <= {HFH_CHANNELS{1'b0}};
          epoch_q      <= 1'b0;
        end else if (clear) begin
          mark_valid_q <= {HFH_CHANNELS{1'b0}};
          mark_epoch_q <= {HFH_CHANNELS{1'b0}};
          epoch_q      <= 1'b0;
        end else begin
          mark_valid_q <= ((mark_valid_q & ~load_onehot) | set_onehot) & ~clear_onehot;
          mark_epoch_q <= (mark_epoch_q & ~set_onehot) | (set_onehot & {HFH_CHANNELS{epoch_q}});
          if (ctx_load) begin
            epoch_q <= nx_epoch;
          end
        end
      end
    end else begin : g_no_marks
      assign nx_follow = 1'b0;

      wire unused_marks = mark_set ^ (^mark_channel) ^ chan_clear_valid ^ (^chan_clear_channel) ^
          nx_epoch;
    end
  endgenerate

  wire unused_decq = dec_full ^ chk_full ^ (^chk_count_fifo);

endmodule
