// Lane reports: done tokens behind the output, counter events and message admission.

module hfh_msg_done (
    clk,
    rst_n,
    clear,
    chan,
    wr_valid,
    beat_sent,
    token_push,
    token_full,
    token_room,
    direct_done,
    overflow,
    malformed,
    admit_end,
    admit_divert_now,
    admit_follow_now,
    admit_index_now,
    done_valid,
    done_channel,
    ev_overflow,
    ev_malformed,
    admit_valid,
    admit_divert,
    admit_follow,
    admit_index,
    admit_channel
);

  `include "hfh_defs.vh"

  parameter integer TOKEN_DEPTH = 32;

  localparam MARK_W = 12;  // beat counters for done tokens, beyond any buffer fill
  localparam TOKEN_W = HFH_CH_W + MARK_W;

  input wire clk;
  input wire rst_n;
  input wire clear;

  input wire [HFH_CH_W-1:0] chan;  // channel of the packet in the lane's context
  input wire wr_valid;  // a beat enters the lane buffer
  input wire beat_sent;  // a beat of the lane leaves on the output

  input wire token_push;  // the packet's last beat is written, done once it is sent
  output wire token_full;
  output wire token_room;  // a packet loaded now will find a free token when it finishes
  input wire direct_done;  // a packet that wrote no beat is done

  input wire overflow;
  input wire malformed;

  input wire admit_end;  // the direct packet has no more messages to admit
  input wire admit_divert_now;
  input wire admit_follow_now;
  input wire [HFH_CNT_W-1:0] admit_index_now;

  output wire done_valid;
  output wire [HFH_CH_W-1:0] done_channel;
  output wire ev_overflow;
  output wire ev_malformed;
  output wire admit_valid;
  output wire admit_divert;
  output wire admit_follow;
  output wire [HFH_CNT_W-1:0] admit_index;
  output wire [HFH_CH_W-1:0] admit_channel;

  reg  [           MARK_W-1:0] written_q;
  reg  [           MARK_W-1:0] sent_q;
  reg                          done_valid_q;
  reg  [         HFH_CH_W-1:0] done_channel_q;
  reg                          ev_overflow_q;
  reg                          ev_malformed_q;
  reg                          admit_valid_q;
  reg                          admit_divert_q;
  reg                          admit_follow_q;
  reg  [        HFH_CNT_W-1:0] admit_index_q;
  reg  [         HFH_CH_W-1:0] admit_channel_q;
  wire [          TOKEN_W-1:0] token_head;
  wire                         token_empty;
  wire [           MARK_W-1:0] token_mark;
  wire [         HFH_CH_W-1:0] token_channel;
  wire [$clog2(TOKEN_DEPTH):0] token_count;

  // DONE TOKENS
  // A token holds the count of buffer writes up to the packet's last beat and retires once
  // as many beats have been sent. A packet that wrote no beat takes the done port first, so
  // a run of retiring tokens never holds up the context and the input queue behind it. The
  // token then retires a cycle later, which the compare by difference allows.
  wire [MARK_W-1:0] sent_past_mark;
  wire              token_retire;

  assign {token_channel, token_mark} = token_head;
  assign sent_past_mark = sent_q - token_mark;
  assign token_retire = ~token_empty & ~sent_past_mark[MARK_W-1] & ~direct_done;

  // Two free entries are needed, because the packet before may push its token in the cycle
  // the next one is loaded. Only the packet in the lane's context pushes tokens, so room at
  // its load is room at its finish.
  localparam integer TOKEN_ROOM_LIMIT = TOKEN_DEPTH - 2;
  localparam [$clog2(TOKEN_DEPTH):0] TOKEN_ROOM_MAX = TOKEN_ROOM_LIMIT[$clog2(TOKEN_DEPTH):0];

  assign token_room = (token_count <= TOKEN_ROOM_MAX);

  hfh_fifo #(
      .WIDTH(TOKEN_W),
      .DEPTH(TOKEN_DEPTH)
  ) u_tokens (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .push     (token_push),
      .push_data({chan, written_q}),
      .full     (token_full),
      .pop      (token_retire),
      .pop_data (token_head),
      .empty    (token_empty),
      .count    (token_count)
  );

  // REPORT REGISTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q      <= {MARK_W{1'b0}};
      sent_q         <= {MARK_W{1'b0}};
      done_valid_q   <= 1'b0;
      done_channel_q <= {HFH_CH_W{1'b0}};
      ev_overflow_q  <= 1'b0;
      ev_malformed_q <= 1'b0;
      admit_valid_q  <= 1'b0;
      admit_divert_q <= 1'b0;
      admit_follow_q <= 1'b0;
    end else if (clear) begin
      written_q      <= {MARK_W{1'b0}};
      sent_q         <= {MARK_W{1'b0}};
      done_valid_q   <= 1'b0;
      done_channel_q <= {HFH_CH_W{1'b0}};
      ev_overflow_q  <= 1'b0;
      ev_malformed_q <= 1'b0;
      admit_valid_q  <= 1'b0;
      admit_divert_q <= 1'b0;
      admit_follow_q <= 1'b0;
    end else begin
      written_q      <= written_q + {{(MARK_W - 1) {1'b0}}, wr_valid};
      sent_q         <= sent_q + {{(MARK_W - 1) {1'b0}}, beat_sent};
      done_valid_q   <= token_retire | direct_done;
      done_channel_q <= token_retire ? token_channel : chan;
      ev_overflow_q  <= overflow;
      ev_malformed_q <= malformed;
      admit_valid_q  <= admit_end;
      admit_divert_q <= admit_end & admit_divert_now;
      admit_follow_q <= admit_end & admit_follow_now;
    end
  end

  always @(posedge clk) begin
    if (admit_end) begin
      admit_index_q   <= admit_index_now;
      admit_channel_q <= chan;
    end
  end

  assign done_valid    = done_valid_q;
  assign done_channel  = done_channel_q;
  assign ev_overflow   = ev_overflow_q;
  assign ev_malformed  = ev_malformed_q;
  assign admit_valid   = admit_valid_q;
  assign admit_divert  = admit_divert_q;
  assign admit_follow  = admit_follow_q;
  assign admit_index   = admit_index_q;
  assign admit_channel = admit_channel_q;

endmodule
