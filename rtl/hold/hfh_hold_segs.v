// Hold segment table: the four segments of every channel and the head each one offers.

module hfh_hold_segs (
    clk,
    rst_n,
    clear,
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
    wr_rel_end,
    pop_we,
    pop_channel,
    pop_next,
    pop_end,
    pop_keep_offer,
    gap_we,
    gap_rel_slot,
    rel_done_we,
    hold_we,
    top_channel,
    top_value,
    cmp_channel,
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

  input wire clk;
  input wire rst_n;
  input wire clear;

  // STAGE 3 WRITE
  input wire [CHANNELS-1:0] wr_we;
  input wire wr_place;  // a placement, which sets the channel's width
  input wire [2:0] wr_top;
  input wire [K-1:0] wr_seg_valid;
  input wire [K*HFH_SEQ_W-1:0] wr_first;
  input wire [K*HFH_SEQ_W-1:0] wr_last;
  input wire [K*H_W-1:0] wr_head;
  input wire [K*H_W-1:0] wr_tail;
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
  input wire [HFH_SEQ_W-1:0] wr_rel_end;

  // HEAD TAKEN, RELEASES ASKED, ANSWERS
  input wire [CHANNELS-1:0] pop_we;
  input wire [HFH_CH_W-1:0] pop_channel;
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
  input wire [HFH_CH_W-1:0] cmp_channel;
  output reg [K*HFH_SEQ_W-1:0] cmp_first;
  output reg [K*HFH_SEQ_W-1:0] cmp_end;
  input wire [HFH_CH_W-1:0] upd_channel;
  output reg [K-1:0] upd_valid;
  output reg [K*HFH_SEQ_W-1:0] upd_first;
  output reg [K*HFH_SEQ_W-1:0] upd_end;
  output reg [K*H_W-1:0] upd_head;
  output reg [K*H_W-1:0] upd_tail;
  output reg [K*K_W-1:0] upd_rank;
  output reg [K-1:0] upd_opened;
  output reg [K-1:0] upd_asked;

  // HEADS FOR THE OFFER ENGINE
  output reg [CHANNELS-1:0] head_valid;
  output reg [CHANNELS*H_W-1:0] head_handle;
  output reg [CHANNELS*HFH_SEQ_W-1:0] head_first;
  output reg [CHANNELS-1:0] rel_want;  // head range is real and its release is asked
  output reg [CHANNELS*HFH_SEQ_W-1:0] rel_end;
  output reg [CHANNELS-1:0] offer_want;  // head segment has no range before it
  output reg [CHANNELS-1:0] seg_any;

  // SEGMENTS
  reg [CHANNELS*K-1:0] seg_valid_q;
  reg [CHANNELS*K*HFH_SEQ_W-1:0] seg_first_q;
  reg [CHANNELS*K*HFH_SEQ_W-1:0] seg_end_q;
  reg [CHANNELS*K*H_W-1:0] seg_head_q;
  reg [CHANNELS*K*H_W-1:0] seg_tail_q;
  reg [CHANNELS*K*K_W-1:0] seg_rank_q;  // position in sequence order
  reg [CHANNELS*3-1:0] top_q;
  reg [CHANNELS*K-1:0] open_q;  // range before the segment reported
  reg [CHANNELS*K-1:0] ask_q;  // release asked by the gap unit

  // READS
  assign top_value = top_q[top_channel*3+:3];

  always @* begin : b_read
    integer k;

    for (k = 0; k < K; k = k + 1) begin
      cmp_first[k*HFH_SEQ_W+:HFH_SEQ_W] = seg_first_q[(cmp_channel*K+k)*HFH_SEQ_W+:HFH_SEQ_W];
      cmp_end[k*HFH_SEQ_W+:HFH_SEQ_W] = seg_end_q[(cmp_channel*K+k)*HFH_SEQ_W+:HFH_SEQ_W];
      upd_valid[k] = seg_valid_q[upd_channel*K+k];
      upd_first[k*HFH_SEQ_W+:HFH_SEQ_W] = seg_first_q[(upd_channel*K+k)*HFH_SEQ_W+:HFH_SEQ_W];
      upd_end[k*HFH_SEQ_W+:HFH_SEQ_W] = seg_end_q[(upd_channel*K+k)*HFH_SEQ_W+:HFH_SEQ_W];
      upd_head[k*H_W+:H_W] = seg_head_q[(upd_channel*K+k)*H_W+:H_W];
      upd_tail[k*H_W+:H_W] = seg_tail_q[(upd_channel*K+k)*H_W+:H_W];
      upd_rank[k*K_W+:K_W] = seg_rank_q[(upd_channel*K+k)*K_W+:K_W];
      upd_opened[k] = open_q[upd_channel*K+k];
      upd_asked[k] = ask_q[upd_channel*K+k];
    end
  end

  // HEAD SEGMENT OF THE POPPED CHANNEL
  reg pop_last;
  reg [K_W-1:0] pop_seg;

  always @* begin : b_pop_last
    integer k;

    pop_last = 1'b0;
    pop_seg  = {K_W{1'b0}};
    for (k = 0; k < K; k = k + 1) begin
      if (seg_valid_q[pop_channel*K+k] && seg_rank_q[(pop_channel*K+k)*K_W+:K_W] == {K_W{1'b0}}) begin
        pop_seg = k[K_W-1:0];
        pop_last = seg_head_q[(pop_channel*K+k)*H_W+:H_W] == seg_tail_q[(pop_channel*K+k)*H_W+:H_W];
      end
    end
  end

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
      head_valid <= {CHANNELS{1'b0}};
      offer_want <= {CHANNELS{1'b0}};
      rel_want <= {CHANNELS{1'b0}};
    end else if (clear) begin
      seg_valid_q <= {(CHANNELS * K) {1'b0}};
      open_q <= {(CHANNELS * K) {1'b0}};
      ask_q <= {(CHANNELS * K) {1'b0}};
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
            open_q[c*K+k] <= (wr_opened[k] | wr_ev_open[k]) & ~wr_ev_close[k];
            ask_q[c*K+k] <= (wr_asked[k] & wr_seg_valid[k] & ~wr_ev_close[k]) |
                (gap_we[c] && gap_rel_slot == k[K_W-1:0]);
          end
          head_valid[c] <= wr_head_valid;
          offer_want[c] <= wr_head_valid && wr_offer;
          rel_want[c]   <= wr_rel;
        end

        // HEAD TAKEN BY THE OFFER ENGINE
        if (pop_we[c]) begin
          for (k = 0; k < K; k = k + 1) begin
            if (pop_last && k[K_W-1:0] == pop_seg) begin
              seg_valid_q[c*K+k] <= 1'b0;
              open_q[c*K+k] <= 1'b0;
              ask_q[c*K+k] <= 1'b0;
            end else if (pop_last && seg_valid_q[c*K+k]) begin
              seg_rank_q[(c*K+k)*K_W+:K_W] <= seg_rank_q[(c*K+k)*K_W+:K_W] - 1'b1;
            end
          end
          offer_want[c] <= pop_keep_offer && !pop_last;
          head_valid[c] <= !pop_last;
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

  // CHANNEL DATA
  // Bounds, handles and the width are only read while a valid bit says so, so they have no
  // reset.
  always @(posedge clk) begin : b_data
    integer c;
    integer k;

    for (c = 0; c < CHANNELS; c = c + 1) begin
      if (wr_we[c]) begin
        for (k = 0; k < K; k = k + 1) begin
          seg_first_q[(c*K+k)*HFH_SEQ_W+:HFH_SEQ_W] <= wr_first[k*HFH_SEQ_W+:HFH_SEQ_W];
          seg_end_q[(c*K+k)*HFH_SEQ_W+:HFH_SEQ_W] <= wr_last[k*HFH_SEQ_W+:HFH_SEQ_W];
          seg_head_q[(c*K+k)*H_W+:H_W] <= wr_head[k*H_W+:H_W];
          seg_tail_q[(c*K+k)*H_W+:H_W] <= wr_tail[k*H_W+:H_W];
        end
        if (wr_place) begin
          top_q[c*3+:3] <= wr_top;
        end
        head_handle[c*H_W+:H_W] <= wr_front_handle;
        head_first[c*HFH_SEQ_W+:HFH_SEQ_W] <= wr_front_first;
        rel_end[c*HFH_SEQ_W+:HFH_SEQ_W] <= wr_rel_end;
      end
      if (pop_we[c]) begin
        for (k = 0; k < K; k = k + 1) begin
          if (!pop_last && k[K_W-1:0] == pop_seg) begin
            seg_head_q[(c*K+k)*H_W+:H_W] <= pop_next;
            seg_first_q[(c*K+k)*HFH_SEQ_W+:HFH_SEQ_W] <= pop_end;
          end
        end
        head_handle[c*H_W+:H_W] <= pop_next;
        head_first[c*HFH_SEQ_W+:HFH_SEQ_W] <= pop_end;
      end
    end
  end

endmodule
