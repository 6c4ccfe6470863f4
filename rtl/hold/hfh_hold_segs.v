// Hold segment table: the four segments of every channel and the head each one offers.

module hfh_hold_segs (
    clk,
    rst_n,
    clear,
    advance,
    wr_valid,
    wr_channel,
    wr_we,
    wr_place,
    wr_top,
    wr_seg_valid,
    wr_first,
    wr_last,
    wr_head,
    wr_tail,
    wr_rank,
    wr_opened,
    wr_asked,
    wr_ev_open,
    wr_ev_close,
    wr_head_valid,
    wr_offer,
    wr_rel,
    wr_front_handle,
    wr_front_first,
    pop_we,
    pop_next,
    pop_end,
    pop_keep_offer,
    gap_we,
    gap_rel_slot,
    rel_done_we,
    hold_we,
    top_channel,
    top_value,
    rd_valid,
    rd_channel,
    cmp_first,
    cmp_end,
    upd_channel,
    upd_valid,
    upd_first,
    upd_end,
    upd_head,
    upd_tail,
    upd_rank,
    upd_opened,
    upd_asked,
    head_valid,
    head_handle,
    head_first,
    rel_want,
    rel_end,
    offer_want,
    seg_any
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hfh_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Channels kept in state; smaller only for formal runs
  parameter integer CHANNELS = HFH_CHANNELS;

  localparam H_W = HFH_HANDLE_W;
  localparam K = HFH_SEGMENTS;
  localparam K_W = HFH_SEG_W;
  localparam SEQS_W = K * HFH_SEQ_W;
  localparam HDLS_W = K * H_W;
  localparam ROW_W = 2 * SEQS_W + 2 * HDLS_W;  // bounds and handles of one channel

  // Fields of a bounds row
  localparam R_FIRST = 0;
  localparam R_END = R_FIRST + SEQS_W;
  localparam R_HEAD = R_END + SEQS_W;
  localparam R_TAIL = R_HEAD + HDLS_W;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire advance;  // the placement pipeline moves on

  // STAGE 3 WRITE
  input wire wr_valid;
  input wire [HFH_CH_W-1:0] wr_channel;
  input wire [CHANNELS-1:0] wr_we;
  input wire wr_place;  // a placement, which sets the channel's width
  input wire [2:0] wr_top;
  input wire [K-1:0] wr_seg_valid;
  input wire [SEQS_W-1:0] wr_first;
  input wire [SEQS_W-1:0] wr_last;
  input wire [HDLS_W-1:0] wr_head;
  input wire [HDLS_W-1:0] wr_tail;
  input wire [K*K_W-1:0] wr_rank;
  input wire [K-1:0] wr_opened;
  input wire [K-1:0] wr_asked;
  input wire [K-1:0] wr_ev_open;
  input wire [K-1:0] wr_ev_close;
  input wire wr_head_valid;
  input wire wr_offer;
  input wire wr_rel;
  input wire [H_W-1:0] wr_front_handle;
  input wire [HFH_SEQ_W-1:0] wr_front_first;

  // HEAD TAKEN, RELEASES ASKED, ANSWERS
  input wire [CHANNELS-1:0] pop_we;
  input wire [H_W-1:0] pop_next;
  input wire [HFH_SEQ_W-1:0] pop_end;
  input wire pop_keep_offer;
  input wire [CHANNELS-1:0] gap_we;
  input wire [K_W-1:0] gap_rel_slot;
  input wire [CHANNELS-1:0] rel_done_we;
  input wire [CHANNELS-1:0] hold_we;

  // READ PORTS
  input wire [HFH_CH_W-1:0] top_channel;
  output wire [2:0] top_value;
  input wire rd_valid;  // stage 1 holds an operation
  input wire [HFH_CH_W-1:0] rd_channel;  // channel of stage 1
  output reg [SEQS_W-1:0] cmp_first;  // stage 2
  output wire [SEQS_W-1:0] cmp_end;
  input wire [HFH_CH_W-1:0] upd_channel;  // channel of stage 3
  output reg [K-1:0] upd_valid;
  output reg [SEQS_W-1:0] upd_first;
  output reg [SEQS_W-1:0] upd_end;
  output reg [HDLS_W-1:0] upd_head;
  output reg [HDLS_W-1:0] upd_tail;
  output reg [K*K_W-1:0] upd_rank;
  output reg [K-1:0] upd_opened;
  output reg [K-1:0] upd_asked;

  // HEADS FOR THE OFFER ENGINE
  output reg [CHANNELS-1:0] head_valid;
  output reg [CHANNELS*H_W-1:0] head_handle;
  output reg [CHANNELS*HFH_SEQ_W-1:0] head_first;
  output reg [CHANNELS-1:0] rel_want;  // head range is real and its release is asked
  output wire [CHANNELS*HFH_SEQ_W-1:0] rel_end;
  output reg [CHANNELS-1:0] offer_want;  // head segment has no range before it
  output reg [CHANNELS-1:0] seg_any;

  // SEGMENT CONTROL
  reg [CHANNELS*K-1:0] seg_valid_q;
  reg [CHANNELS*K*K_W-1:0] seg_rank_q;  // position in sequence order
  reg [CHANNELS*3-1:0] top_q;
  reg [CHANNELS*K-1:0] open_q;  // range before the segment reported
  reg [CHANNELS*K-1:0] ask_q;  // release asked by the gap unit
  reg [CHANNELS*K-1:0] moved_q;  // head segment popped since the row was written
  reg [CHANNELS*K_W-1:0] front_seg_q;  // segment of rank 0
  reg [CHANNELS*H_W-1:0] front_tail_q;

  // WRITTEN FRONT
  reg [K_W-1:0] wr_front_seg;
  reg [H_W-1:0] wr_front_tail;

  always @* begin : b_front
    integer k;

    wr_front_seg  = {K_W{1'b0}};
    wr_front_tail = wr_tail[0+:H_W];
    for (k = K - 1; k >= 0; k = k - 1) begin
      if (wr_seg_valid[k] && wr_rank[k*K_W+:K_W] == {K_W{1'b0}}) begin
        wr_front_seg  = k[K_W-1:0];
        wr_front_tail = wr_tail[k*H_W+:H_W];
      end
    end
  end

  // HEAD SEGMENT OF EVERY CHANNEL
  // The head of the front segment is the channel's head handle, so a pop's last-packet test
  // and segment come from the popped channel's own flops.
  reg [CHANNELS-1:0] pop_last;

  always @* begin : b_pop_last
    integer c;

    for (c = 0; c < CHANNELS; c = c + 1) begin
      pop_last[c] = head_handle[c*H_W+:H_W] == front_tail_q[c*H_W+:H_W];
    end
  end

  // BOUNDS AND HANDLES
  // One row per channel, written by stage 3 and read for stage 2. A channel has at most
  // one operation in the pipeline, so the row read in stage 1 is never written before
  // that operation's own stage 3. Pops leave the row alone and mark the moved segment,
  // whose head and first are then the channel's head handle and head first.
  wire [ROW_W-1:0] row_rdata;

  hfh_ram_1r1w #(
      .WIDTH(ROW_W),
      .DEPTH(CHANNELS)
  ) u_bounds (
      .clk  (clk),
      .we   (wr_valid),
      .waddr(wr_channel),
      .wdata({wr_tail, wr_head, wr_last, wr_first}),
      .re   (advance && rd_valid),
      .raddr(rd_channel),
      .rdata(row_rdata)
  );

  // FLAGS AND HEAD READ IN STAGE 1
  reg [K-1:0] c2_moved_q;
  reg [H_W-1:0] c2_front_handle_q;
  reg [HFH_SEQ_W-1:0] c2_front_first_q;
  reg [K-1:0] c2_valid_q;
  reg [K*K_W-1:0] c2_rank_q;
  reg [K-1:0] c2_opened_q;
  reg [HDLS_W-1:0] c2_head;

  always @(posedge clk) begin
    if (advance && rd_valid) begin
      c2_moved_q <= moved_q[rd_channel*K+:K];
      c2_front_handle_q <= head_handle[rd_channel*H_W+:H_W];
      c2_front_first_q <= head_first[rd_channel*HFH_SEQ_W+:HFH_SEQ_W];
      c2_valid_q <= seg_valid_q[rd_channel*K+:K];
      c2_rank_q <= seg_rank_q[rd_channel*K*K_W+:K*K_W];
      c2_opened_q <= open_q[rd_channel*K+:K];
    end
  end

  assign cmp_end = row_rdata[R_END+:SEQS_W];

  always @* begin : b_cmp
    integer k;

    for (k = 0; k < K; k = k + 1) begin
      cmp_first[k*HFH_SEQ_W+:HFH_SEQ_W] = c2_moved_q[k] ? c2_front_first_q :
          row_rdata[R_FIRST+k*HFH_SEQ_W+:HFH_SEQ_W];
      c2_head[k*H_W+:H_W] = c2_moved_q[k] ? c2_front_handle_q : row_rdata[R_HEAD+k*H_W+:H_W];
    end
  end

  // STAGE 3 COPY
  // The release asks can change while the operation is in the pipeline, so they are read
  // in stage 3.
  always @(posedge clk) begin
    if (advance) begin
      upd_valid <= c2_valid_q;
      upd_rank <= c2_rank_q;
      upd_opened <= c2_opened_q;
      upd_first <= cmp_first;
      upd_end <= cmp_end;
      upd_head <= c2_head;
      upd_tail <= row_rdata[R_TAIL+:HDLS_W];
    end
  end

  always @* begin
    upd_asked = ask_q[upd_channel*K+:K];
  end

  assign top_value = top_q[top_channel*3+:3];

  // CHANNEL CONTROL STATE
  // The channel is locked while its candidate is in flight, so stage 3 and a pop never
  // write the same channel in one cycle.
  always @(posedge clk or negedge rst_n) begin : b_state
    integer c;
    integer k;

    if (!rst_n) begin
      seg_valid_q <= {(CHANNELS * K) {1'b0}};
      seg_rank_q <= {(CHANNELS * K * K_W) {1'b0}};
      open_q <= {(CHANNELS * K) {1'b0}};
      ask_q <= {(CHANNELS * K) {1'b0}};
      moved_q <= {(CHANNELS * K) {1'b0}};
      front_seg_q <= {(CHANNELS * K_W) {1'b0}};
      head_valid <= {CHANNELS{1'b0}};
      offer_want <= {CHANNELS{1'b0}};
      rel_want <= {CHANNELS{1'b0}};
    end else if (clear) begin
      seg_valid_q <= {(CHANNELS * K) {1'b0}};
      open_q <= {(CHANNELS * K) {1'b0}};
      ask_q <= {(CHANNELS * K) {1'b0}};
      moved_q <= {(CHANNELS * K) {1'b0}};
      head_valid <= {CHANNELS{1'b0}};
      offer_want <= {CHANNELS{1'b0}};
      rel_want <= {CHANNELS{1'b0}};
    end else begin
      for (c = 0; c < CHANNELS; c = c + 1) begin
        // STAGE 3 WRITE
        if (wr_we[c]) begin
          for (k = 0; k < K; k = k + 1) begin
            seg_valid_q[c*K+k] <= wr_seg_valid[k];
            seg_rank_q[(c*K+k)*K_W+:K_W] <= wr_rank[k*K_W+:K_W];
            open_q[c*K+k] <= wr_ev_open[k] | (wr_opened[k] & ~wr_ev_close[k]);
            ask_q[c*K+k] <= (wr_asked[k] & wr_seg_valid[k] & ~wr_ev_close[k]) |
                (gap_we[c] && gap_rel_slot == k[K_W-1:0]);
          end
          moved_q[c*K+:K] <= {K{1'b0}};
          front_seg_q[c*K_W+:K_W] <= wr_front_seg;
          head_valid[c] <= wr_head_valid;
          offer_want[c] <= wr_head_valid && wr_offer;
          rel_want[c] <= wr_rel;
        end

        // HEAD TAKEN BY THE OFFER ENGINE
        if (pop_we[c]) begin
          for (k = 0; k < K; k = k + 1) begin
            if (k[K_W-1:0] == front_seg_q[c*K_W+:K_W]) begin
              if (pop_last[c]) begin
                seg_valid_q[c*K+k] <= 1'b0;
                open_q[c*K+k] <= 1'b0;
                ask_q[c*K+k] <= 1'b0;
                moved_q[c*K+k] <= 1'b0;
              end else begin
                moved_q[c*K+k] <= 1'b1;
              end
            end else if (pop_last[c] && seg_valid_q[c*K+k]) begin
              seg_rank_q[(c*K+k)*K_W+:K_W] <= seg_rank_q[(c*K+k)*K_W+:K_W] - 1'b1;
            end
          end
          offer_want[c] <= pop_keep_offer && !pop_last[c];
          head_valid[c] <= !pop_last[c];
        end

        // GAP RELEASE ASKED
        if (gap_we[c] && !wr_we[c]) begin
          for (k = 0; k < K; k = k + 1) begin
            if (gap_rel_slot == k[K_W-1:0]) begin
              ask_q[c*K+k] <= 1'b1;
            end
          end
        end

        // ANSWERS OF THE ARBITER
        if (rel_done_we[c]) begin
          rel_want[c] <= 1'b0;
        end
        if (hold_we[c]) begin
          offer_want[c] <= 1'b0;
          rel_want[c]   <= 1'b0;
        end
      end
    end
  end

  always @* begin : b_seg_any
    integer c;

    for (c = 0; c < CHANNELS; c = c + 1) begin
      seg_any[c] = |seg_valid_q[c*K+:K];
    end
  end

  // A head range is asked only while the head is not offered, so no pop has come since the
  // last stage 3 write, and the range then ends at the head first sequence.
  assign rel_end = head_first;

  // CHANNEL DATA
  // The width, the front tail and the head fields are only read while a valid bit says
  // so, so they have no reset.
  always @(posedge clk) begin : b_data
    integer c;

    for (c = 0; c < CHANNELS; c = c + 1) begin
      if (wr_we[c]) begin
        if (wr_place) begin
          top_q[c*3+:3] <= wr_top;
        end
        front_tail_q[c*H_W+:H_W] <= wr_front_tail;
        head_handle[c*H_W+:H_W] <= wr_front_handle;
        head_first[c*HFH_SEQ_W+:HFH_SEQ_W] <= wr_front_first;
      end
      if (pop_we[c]) begin
        head_handle[c*H_W+:H_W] <= pop_next;
        head_first[c*HFH_SEQ_W+:HFH_SEQ_W] <= pop_end;
      end
    end
  end

endmodule
