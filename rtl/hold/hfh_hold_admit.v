// Hold admission queues: direct packets whose lane has not yet reported how far it got.

module hfh_hold_admit (
    clk,
    rst_n,
    clear,
    push_valid,
    push_data,
    push_bad,
    push_reported,
    push_divert,
    push_index,
    wait_next,
    admit_valid,
    admit_divert,
    admit_index,
    queued,
    full,
    withhold,
    kept,
    kept_channel,
    place_valid,
    place_ready,
    place_data,
    place_index,
    free_valid,
    free_ready,
    free_handle
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hfh_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Fields of a packet, handle and channel first
  parameter integer DATA_W = 16;

  localparam S = HFH_SOURCES;
  localparam H_W = HFH_HANDLE_W;
  localparam DEPTH = 4;
  localparam P_W = 2;
  localparam SRC_W = 3;
  localparam ENTRIES = 1 << (SRC_W + P_W);  // addressed by {source, pointer}

  input wire clk;
  input wire rst_n;
  input wire clear;

  // PACKETS LEAVING THEIR SOURCE REGISTER
  input wire [S-1:0] push_valid;
  input wire [S*DATA_W-1:0] push_data;
  input wire [S-1:0] push_bad;  // its check failed
  input wire [S-1:0] push_reported;  // its report came while it waited in the register
  input wire [S-1:0] push_divert;
  input wire [S*HFH_CNT_W-1:0] push_index;
  input wire [S-1:0] wait_next;  // the register holds a direct packet not yet placed or freed

  // ADMISSION REPORTS
  input wire [S-1:0] admit_valid;
  input wire [S-1:0] admit_divert;
  input wire [S*HFH_CNT_W-1:0] admit_index;
  output wire [S-1:0] queued;  // the report belongs to a queued packet
  output wire [S-1:0] full;
  output reg [S-1:0] withhold;  // a fifth packet could arrive, keep the ready handle back
  output wire [S-1:0] kept;  // a diverted packet waits for its placement
  output wire [S*HFH_CH_W-1:0] kept_channel;

  // REQUESTS
  output wire place_valid;
  input wire place_ready;
  output wire [DATA_W-1:0] place_data;
  output wire [HFH_CNT_W-1:0] place_index;
  output wire free_valid;
  input wire free_ready;
  output wire [H_W-1:0] free_handle;

  // QUEUES
  // A line's frame check comes before its next header, so a packet is queued with its
  // check known. Reports of a lane come in packet order, so each goes to the oldest
  // packet of its source without one. A report in the cycle of the push goes with it. A
  // reported packet that still waits behind the queue in its register is queued reported.
  reg [DATA_W-1:0] data_q[0:ENTRIES-1];
  reg [ENTRIES-1:0] bad_q;
  reg [ENTRIES-1:0] done_q;  // the report has come
  reg [ENTRIES-1:0] divert_q;
  reg [HFH_CNT_W-1:0] index_q[0:ENTRIES-1];
  reg [S*P_W-1:0] wr_q;
  reg [S*P_W-1:0] rd_q;
  reg [S*P_W-1:0] rep_q;  // next entry to take a report
  reg [S*(P_W+1)-1:0] count_q;
  reg [S*(P_W+1)-1:0] unrep_q;  // entries without a report

  reg [S-1:0] head_place;
  reg [S-1:0] head_free;

  always @* begin : b_heads
    integer g;
    reg [SRC_W+P_W-1:0] e;

    for (g = 0; g < S; g = g + 1) begin
      e = {g[SRC_W-1:0], rd_q[g*P_W+:P_W]};
      head_place[g] = count_q[g*(P_W+1)+:P_W+1] != {(P_W + 1) {1'b0}} && done_q[e] &&
          divert_q[e] && !bad_q[e];
      head_free[g] = count_q[g*(P_W+1)+:P_W+1] != {(P_W + 1) {1'b0}} && done_q[e] &&
          !(divert_q[e] && !bad_q[e]);
    end
  end

  genvar gq;
  generate
    for (gq = 0; gq < S; gq = gq + 1) begin : g_flags
      assign queued[gq] = unrep_q[gq*(P_W+1)+:P_W+1] != {(P_W + 1) {1'b0}};
      assign full[gq] = count_q[gq*(P_W+1)+:P_W+1] == DEPTH[P_W:0];
      assign kept[gq] = head_place[gq];
      assign kept_channel[gq*HFH_CH_W+:HFH_CH_W] = data_q[{
        gq[SRC_W-1:0], rd_q[gq*P_W+:P_W]
      }][DATA_W-H_W-1-:HFH_CH_W];
    end
  endgenerate

  // PICKS
  // Lowest source first. A queued packet is older than its source register, so its
  // requests go before the registers'.
  reg [SRC_W-1:0] place_src;
  reg [SRC_W-1:0] free_src;

  always @* begin : b_pick
    integer g;

    place_src = {SRC_W{1'b0}};
    free_src  = {SRC_W{1'b0}};
    for (g = S - 1; g >= 0; g = g - 1) begin
      if (head_place[g]) begin
        place_src = g[SRC_W-1:0];
      end
      if (head_free[g]) begin
        free_src = g[SRC_W-1:0];
      end
    end
  end

  wire [SRC_W+P_W-1:0] place_entry = {place_src, rd_q[place_src*P_W+:P_W]};

  assign place_valid = |head_place;
  assign place_data  = data_q[place_entry];
  assign place_index = index_q[place_entry];
  assign free_valid  = |head_free;
  assign free_handle = data_q[{free_src, rd_q[free_src*P_W+:P_W]}][DATA_W-1-:H_W];

  reg [S-1:0] pop;
  reg [S-1:0] report;  // a report for a queued packet
  reg [S-1:0] push_done;  // a report for the packet pushed in this cycle

  always @* begin : b_pop
    integer g;

    for (g = 0; g < S; g = g + 1) begin
      pop[g] = (head_place[g] && place_ready && place_src == g[SRC_W-1:0]) ||
          (head_free[g] && free_ready && free_src == g[SRC_W-1:0]);
      report[g] = admit_valid[g] && queued[g];
      push_done[g] = push_valid[g] && (push_reported[g] || (admit_valid[g] && !queued[g]));
    end
  end

  // STATE
  always @(posedge clk or negedge rst_n) begin : b_state
    integer g;
    reg [P_W:0] count;
    reg [P_W:0] unrep;

    if (!rst_n) begin
      wr_q <= {(S * P_W) {1'b0}};
      rd_q <= {(S * P_W) {1'b0}};
      rep_q <= {(S * P_W) {1'b0}};
      count_q <= {(S * (P_W + 1)) {1'b0}};
      unrep_q <= {(S * (P_W + 1)) {1'b0}};
      done_q <= {ENTRIES{1'b0}};
      withhold <= {S{1'b0}};
    end else if (clear) begin
      wr_q <= {(S * P_W) {1'b0}};
      rd_q <= {(S * P_W) {1'b0}};
      rep_q <= {(S * P_W) {1'b0}};
      count_q <= {(S * (P_W + 1)) {1'b0}};
      unrep_q <= {(S * (P_W + 1)) {1'b0}};
      done_q <= {ENTRIES{1'b0}};
      withhold <= {S{1'b0}};
    end else begin
      for (g = 0; g < S; g = g + 1) begin
        count = count_q[g*(P_W+1)+:P_W+1];
        unrep = unrep_q[g*(P_W+1)+:P_W+1];
        if (pop[g]) begin
          rd_q[g*P_W+:P_W] <= rd_q[g*P_W+:P_W] + 1'b1;
          count = count - 1'b1;
        end
        if (report[g]) begin
          done_q[{g[SRC_W-1:0], rep_q[g*P_W+:P_W]}] <= 1'b1;
          rep_q[g*P_W+:P_W] <= rep_q[g*P_W+:P_W] + 1'b1;
          unrep = unrep - 1'b1;
        end
        if (push_valid[g]) begin
          done_q[{g[SRC_W-1:0], wr_q[g*P_W+:P_W]}] <= push_done[g];
          wr_q[g*P_W+:P_W] <= wr_q[g*P_W+:P_W] + 1'b1;
          count = count + 1'b1;
          if (push_done[g]) begin
            rep_q[g*P_W+:P_W] <= rep_q[g*P_W+:P_W] + 1'b1;
          end else begin
            unrep = unrep + 1'b1;
          end
        end
        count_q[g*(P_W+1)+:P_W+1] <= count;
        unrep_q[g*(P_W+1)+:P_W+1] <= unrep;

        // The arbiter reads the ready handle a cycle before the decision reaches hold, so
        // the handle is held back from the state at the end of this cycle. Both terms rise
        // only with a kept decision, so a ready handle never falls without a take.
        withhold[g] <= count == DEPTH[P_W:0] && wait_next[g];
      end
    end
  end

  always @(posedge clk) begin : b_data
    integer g;
    reg [SRC_W+P_W-1:0] entry;

    for (g = 0; g < S; g = g + 1) begin
      if (push_valid[g]) begin
        entry = {g[SRC_W-1:0], wr_q[g*P_W+:P_W]};
        data_q[entry] <= push_data[g*DATA_W+:DATA_W];
        bad_q[entry] <= push_bad[g];
        divert_q[entry] <= push_reported[g] ? push_divert[g] : admit_divert[g];
        index_q[entry] <= push_reported[g] ? push_index[g*HFH_CNT_W+:HFH_CNT_W] :
            admit_index[g*HFH_CNT_W+:HFH_CNT_W];
      end
      if (report[g]) begin
        divert_q[{g[SRC_W-1:0], rep_q[g*P_W+:P_W]}] <= admit_divert[g];
        index_q[{g[SRC_W-1:0], rep_q[g*P_W+:P_W]}]  <= admit_index[g*HFH_CNT_W+:HFH_CNT_W];
      end
    end
  end

endmodule
