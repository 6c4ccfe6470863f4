// Input beat queue of a lane, with the length of every packet whose last beat is queued.

module hfh_msg_inq (
    clk,
    rst_n,
    clear,
    flush,
    now,
    push,
    push_data,
    push_keep,
    push_last,
    stored,
    dropped,
    arriving_beats,
    arriving_end,
    count,
    read_offset,
    cur_data,
    cur_stamp,
    next_data,
    pop_count,
    pkt_valid,
    pkt_beats,
    pkt_end,
    pkt_pop
);

  `include "hfh_defs.vh"

  parameter integer DEPTH = 16;
  parameter integer ADDR_W = 4;
  parameter integer BNUM_W = 9;
  parameter integer STAMP_W = 5;

  localparam PKT_DEPTH = 2 * DEPTH;  // a packet lost whole still needs an entry
  localparam PKT_ADDR_W = ADDR_W + 1;
  localparam END_W = BNUM_W + 3;  // byte position just past the frame, from the first beat
  localparam PKT_W = 1 + END_W + BNUM_W;  // {lost, end, beats stored}
  localparam [ADDR_W:0] FULL = DEPTH[ADDR_W:0];
  localparam [PKT_ADDR_W:0] PKT_FULL = PKT_DEPTH[PKT_ADDR_W:0];

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire flush;  // drop everything, a datapath reset is pending
  input wire [STAMP_W-1:0] now;

  input wire push;
  input wire [HFH_DATA_W-1:0] push_data;
  input wire [HFH_KEEP_W-1:0] push_keep;
  input wire push_last;
  output wire stored;
  output wire dropped;
  output wire [BNUM_W-1:0] arriving_beats;  // beats of the arriving packet, this one included
  output wire [END_W-1:0] arriving_end;  // frame end if the pushed beat is the last

  output wire [ADDR_W:0] count;
  input wire [ADDR_W-1:0] read_offset;
  output wire [HFH_DATA_W-1:0] cur_data;
  output wire [STAMP_W-1:0] cur_stamp;
  output wire [HFH_DATA_W-1:0] next_data;
  input wire [ADDR_W:0] pop_count;

  output wire pkt_valid;
  output wire [BNUM_W-1:0] pkt_beats;
  output wire [END_W-1:0] pkt_end;
  input wire pkt_pop;

  reg [HFH_DATA_W-1:0] mem[0:DEPTH-1];
  reg [STAMP_W-1:0] stamp[0:DEPTH-1];
  reg [ADDR_W-1:0] wr_q;
  reg [ADDR_W-1:0] rd_q;
  reg [ADDR_W:0] count_q;
  reg [BNUM_W-1:0] beats_q;
  reg [3:0] keep_bytes;
  reg lost_q;  // the arriving packet lost a beat, so the rest is dropped

  reg [PKT_W-1:0] pkt_mem[0:PKT_DEPTH-1];
  reg [PKT_ADDR_W-1:0] pkt_wr_q;
  reg [PKT_ADDR_W-1:0] pkt_rd_q;
  reg [PKT_ADDR_W:0] pkt_count_q;

  wire pkt_push;
  wire [PKT_W-1:0] pkt_head;
  wire [ADDR_W-1:0] cur_index;
  wire [ADDR_W-1:0] next_index;

  assign stored = push & ~lost_q & (count_q != FULL);
  assign dropped = push & ~stored;
  assign pkt_push = push & push_last & (pkt_count_q != PKT_FULL);
  assign arriving_beats = beats_q + 1'b1;
  assign arriving_end = {beats_q, 3'b000} + {{(END_W - 4) {1'b0}}, keep_bytes};

  // Bytes of the pushed beat, from its contiguous TKEEP
  always @* begin
    casez (push_keep)
      8'b1???????: keep_bytes = 4'd8;
      8'b01??????: keep_bytes = 4'd7;
      8'b001?????: keep_bytes = 4'd6;
      8'b0001????: keep_bytes = 4'd5;
      8'b00001???: keep_bytes = 4'd4;
      8'b000001??: keep_bytes = 4'd3;
      8'b0000001?: keep_bytes = 4'd2;
      8'b00000001: keep_bytes = 4'd1;
      default: keep_bytes = 4'd0;
    endcase
  end

  // STORAGE
  always @(posedge clk) begin
    if (stored) begin
      mem[wr_q]   <= push_data;
      stamp[wr_q] <= now;
    end
    if (pkt_push) begin
      pkt_mem[pkt_wr_q] <= {
        lost_q | dropped, arriving_end, beats_q + {{(BNUM_W - 1) {1'b0}}, stored}
      };
    end
  end

  // POINTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_q        <= {ADDR_W{1'b0}};
      rd_q        <= {ADDR_W{1'b0}};
      count_q     <= {(ADDR_W + 1) {1'b0}};
      beats_q     <= {BNUM_W{1'b0}};
      lost_q      <= 1'b0;
      pkt_wr_q    <= {PKT_ADDR_W{1'b0}};
      pkt_rd_q    <= {PKT_ADDR_W{1'b0}};
      pkt_count_q <= {(PKT_ADDR_W + 1) {1'b0}};
    end else if (clear | flush) begin
      wr_q        <= {ADDR_W{1'b0}};
      rd_q        <= {ADDR_W{1'b0}};
      count_q     <= {(ADDR_W + 1) {1'b0}};
      beats_q     <= {BNUM_W{1'b0}};
      lost_q      <= 1'b0;
      pkt_wr_q    <= {PKT_ADDR_W{1'b0}};
      pkt_rd_q    <= {PKT_ADDR_W{1'b0}};
      pkt_count_q <= {(PKT_ADDR_W + 1) {1'b0}};
    end else begin
      if (stored) begin
        wr_q <= wr_q + 1'b1;
      end
      rd_q    <= rd_q + pop_count[ADDR_W-1:0];
      count_q <= count_q + {{ADDR_W{1'b0}}, stored} - pop_count;
      if (push) begin
        if (push_last) begin
          beats_q <= {BNUM_W{1'b0}};
          lost_q  <= 1'b0;
        end else begin
          beats_q <= beats_q + {{(BNUM_W - 1) {1'b0}}, stored};
          lost_q  <= lost_q | dropped;
        end
      end
      if (pkt_push) begin
        pkt_wr_q <= pkt_wr_q + 1'b1;
      end
      if (pkt_pop) begin
        pkt_rd_q <= pkt_rd_q + 1'b1;
      end
      pkt_count_q <= pkt_count_q + {{PKT_ADDR_W{1'b0}}, pkt_push} - {{PKT_ADDR_W{1'b0}}, pkt_pop};
    end
  end

  // READ
  assign cur_index = rd_q + read_offset;
  assign next_index = cur_index + 1'b1;
  assign cur_data = mem[cur_index];
  assign cur_stamp = stamp[cur_index];
  assign next_data = mem[next_index];
  assign count = count_q;

  assign pkt_valid = (pkt_count_q != {(PKT_ADDR_W + 1) {1'b0}});
  assign pkt_head = pkt_mem[pkt_rd_q];
  assign pkt_beats = pkt_head[BNUM_W-1:0];
  assign pkt_end = pkt_head[BNUM_W+END_W-1:BNUM_W];

  wire unused_inq = pkt_head[PKT_W-1];

endmodule
