// Byte window of a lane: realigns the bytes under the pointer and checks the length field.

module hfh_msg_window (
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
    w_beats,
    w_end,
    ptr_q,
    end_q,
    head_q,
    rem_q,
    beats_done_q,
    in_msg_q,
    resv_q,
    len_two_q,
    len_le_q,
    len_incl_q,
    space_beats,
    avail,
    behind,
    backlog_old,
    backlog_new,
    new_here,
    cur_stamp,
    no_field,
    field_here,
    field_gone,
    len_bad,
    fits,
    first_last,
    msg_len,
    ptr_after_msg,
    cont_last,
    beat_is_last,
    bytes_ok,
    bytes_lost,
    out_data,
    out_keep
);

  `include "hfh_defs.vh"

  parameter integer IN_ADDR_W = 4;
  parameter integer BUF_ADDR_W = 9;

  localparam STAMP_W = 5;
  localparam PTR_W = 12;  // byte position in the packet's beats, poff + payload offset
  localparam BNUM_W = PTR_W - 3;  // beat number in the packet
  localparam LEN_W = 17;  // message length, field plus its own width
  localparam CREDIT_W = BUF_ADDR_W + 1;

  input wire [STAMP_W-1:0] now;
  input wire [HFH_DATA_W-1:0] beat_data;  // arriving beat, used in its own cycle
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
  input wire [BNUM_W-1:0] w_beats;
  input wire [PTR_W-1:0] w_end;

  input wire [PTR_W-1:0] ptr_q;
  input wire [PTR_W-1:0] end_q;
  input wire [BNUM_W-1:0] head_q;
  input wire [LEN_W-1:0] rem_q;
  input wire beats_done_q;
  input wire in_msg_q;
  input wire resv_q;
  input wire len_two_q;
  input wire len_le_q;
  input wire len_incl_q;
  input wire [CREDIT_W-1:0] space_beats;

  output wire [BNUM_W-1:0] avail;
  output wire [BNUM_W-1:0] behind;  // beats wholly before the pointer
  output wire [IN_ADDR_W:0] backlog_old;  // queued beats past the pointer, none arriving
  output wire [IN_ADDR_W:0] backlog_new;  // the same with a beat arriving
  output wire new_here;
  output wire [STAMP_W-1:0] cur_stamp;
  output wire no_field;
  output wire field_here;
  output wire field_gone;
  output wire len_bad;
  output wire fits;
  output wire first_last;
  output wire [LEN_W-1:0] msg_len;
  output wire [PTR_W-1:0] ptr_after_msg;
  output wire cont_last;
  output wire beat_is_last;
  output wire bytes_ok;
  output wire bytes_lost;
  output wire [HFH_DATA_W-1:0] out_data;
  output reg [HFH_KEEP_W-1:0] out_keep;

  // Window on the queue
  wire [    BNUM_W-1:0] beat_num;
  wire [           2:0] offset;
  wire [    BNUM_W-1:0] beat_dist;
  wire                  cur_here;
  wire                  next_here;
  wire                  cur_gone;
  wire                  next_gone;
  wire                  end_known;
  wire [    BNUM_W-1:0] end_beats;
  wire [     PTR_W-1:0] end_pos;
  wire [HFH_DATA_W-1:0] cur_data;
  wire [HFH_DATA_W-1:0] next_data;
  reg  [HFH_DATA_W-1:0] shifted;
  wire [    BNUM_W-1:0] queued;
  wire                  cur_new;
  wire                  next_new;
  wire [    BNUM_W-1:0] beat_next;

  // The beat arriving in this cycle is used at once when it belongs to the packet being
  // split. It still enters the queue and may be popped in the same cycle.
  assign beat_num = ptr_q[PTR_W-1:3];
  assign offset = ptr_q[2:0];
  assign beat_dist = beat_num - head_q;
  assign new_here = beat_store & ~side_valid & ~beats_done_q;
  assign queued = beats_done_q ? {BNUM_W{1'b0}} :
      side_valid ? (side_beats - head_q) : {{(BNUM_W - IN_ADDR_W - 1) {1'b0}}, in_count};
  assign avail = queued + {{(BNUM_W - 1) {1'b0}}, new_here};

  // The arriving beat comes late in the cycle, so the compares are made on the queued
  // beats alone and the arriving beat is ORed in after them. An arriving beat implies an
  // input queue count, which cannot wrap the sum.
  assign beat_next = beat_dist + 1'b1;
  assign cur_new = new_here & (beat_dist == queued);
  assign next_new = new_here & (beat_next == queued);
  assign cur_here = (beat_dist < queued) | cur_new;
  assign next_here = (beat_next < queued) | next_new;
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

  // Backlog for the overflow cut, both ways of the arriving beat
  wire               dist_old;
  wire               dist_new;
  wire [IN_ADDR_W:0] behind_old;
  wire [IN_ADDR_W:0] behind_new;

  assign dist_old    = beat_dist < queued;
  assign dist_new    = beat_dist <= queued;
  assign behind_old  = dist_old ? beat_dist[IN_ADDR_W:0] : queued[IN_ADDR_W:0];
  assign behind_new  = dist_new ? beat_dist[IN_ADDR_W:0] : queued[IN_ADDR_W:0] + 1'b1;
  assign backlog_old = in_count - behind_old;
  assign backlog_new = in_count + 1'b1 - behind_new;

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
  wire        [   PTR_W-1:0] ptr_adj;
  wire                       len_short;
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
  assign fits = resv_q & (space_now != {CREDIT_W{1'b0}}) &
      ({1'b0, field} <= {{(LEN_W - CREDIT_W - 3) {1'b0}}, space_limit});
  assign first_last = (field <= {12'd0, last_limit});
  assign first_next = (offset != 3'd0) &
      ((next_limit < 5'sd0) | ({1'b0, field} > {13'd0, next_limit[3:0]}));

  // Lengths for the register updates only
  assign msg_len = {1'b0, field} + {{(LEN_W - 2) {1'b0}}, len_adj};
  assign ptr_adj = ptr_q + {{(PTR_W - 2) {1'b0}}, len_adj};
  assign ptr_after_msg = ptr_adj + field[PTR_W-1:0];

  // BEAT OF A MESSAGE
  wire [           3:0] cont_bytes;
  wire                  cont_next;
  wire [           3:0] first_bytes;
  wire [           3:0] beat_bytes;
  wire                  need_next;
  reg  [HFH_KEEP_W-1:0] frame_mask;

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

  wire unused_window = ^next_data[HFH_DATA_W-1:HFH_DATA_W-8];

endmodule
