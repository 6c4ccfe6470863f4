// Pending-winner records of the arbiter, one per line.

module hfh_arb_rec (
    clk,
    rst_n,
    clear,
    fc_hit,
    wr_channel,
    wr_direct,
    wr_set_record,
    wr_first,
    wr_tag,
    wr_handle,
    wr_cancel_first,
    wr_end,
    wr_restore,
    wr_time,
    wr_gap,
    wr_start,
    wr_cand_record,
    wr_cand_tag,
    divert_record,
    divert_value,
    rec_valid,
    rec_channel,
    rec_tag,
    rec_handle,
    rec_deliver,
    rec_hold,
    rec_first,
    rec_cancel_first,
    rec_end,
    rec_restore,
    rec_time,
    rec_gap,
    rec_start
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hfh_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire [HFH_LINES-1:0] fc_hit;
  input wire [HFH_LINES*HFH_CH_W-1:0] wr_channel;
  input wire [HFH_LINES-1:0] wr_direct;
  input wire [HFH_LINES-1:0] wr_set_record;
  input wire [HFH_LINES-1:0] wr_first;
  input wire [HFH_LINES*HFH_TAG_W-1:0] wr_tag;
  input wire [HFH_LINES*HFH_HANDLE_W-1:0] wr_handle;
  input wire [HFH_LINES*HFH_SEQ_W-1:0] wr_cancel_first;
  input wire [HFH_LINES*HFH_SEQ_W-1:0] wr_end;
  input wire [HFH_LINES*HFH_SEQ_W-1:0] wr_restore;
  input wire [HFH_LINES*HFH_TS_W-1:0] wr_time;
  input wire [HFH_LINES-1:0] wr_gap;
  input wire [HFH_LINES-1:0] wr_start;  // session flag pending before the winner
  input wire [HFH_LINES-1:0] wr_cand_record;  // the candidate's record goes to this line
  input wire [HFH_TAG_W-1:0] wr_cand_tag;
  input wire [HFH_LINES-1:0] divert_record;  // record whose end moves with E
  input wire [HFH_SEQ_W-1:0] divert_value;
  output reg [HFH_LINES-1:0] rec_valid;
  output reg [HFH_LINES*HFH_CH_W-1:0] rec_channel;
  output reg [HFH_LINES*HFH_TAG_W-1:0] rec_tag;
  output reg [HFH_LINES*HFH_HANDLE_W-1:0] rec_handle;
  output reg [HFH_LINES-1:0] rec_deliver;  // direct packet, its check goes to the lane
  output reg [HFH_LINES-1:0] rec_hold;  // released from hold, its check goes to hold
  output reg [HFH_LINES-1:0] rec_first;  // first packet after a reset
  output reg [HFH_LINES*HFH_SEQ_W-1:0] rec_cancel_first;
  output reg [HFH_LINES*HFH_SEQ_W-1:0] rec_end;
  output reg [HFH_LINES*HFH_SEQ_W-1:0] rec_restore;
  output reg [HFH_LINES*HFH_TS_W-1:0] rec_time;
  output reg [HFH_LINES-1:0] rec_gap;
  output reg [HFH_LINES-1:0] rec_start;

  reg [HFH_LINES-1:0] rec_valid_d;
  reg [HFH_LINES*HFH_CH_W-1:0] rec_channel_d;
  reg [HFH_LINES*HFH_TAG_W-1:0] rec_tag_d;
  reg [HFH_LINES*HFH_HANDLE_W-1:0] rec_handle_d;
  reg [HFH_LINES-1:0] rec_deliver_d;
  reg [HFH_LINES-1:0] rec_hold_d;
  reg [HFH_LINES-1:0] rec_first_d;
  reg [HFH_LINES*HFH_SEQ_W-1:0] rec_cancel_first_d;
  reg [HFH_LINES*HFH_SEQ_W-1:0] rec_end_d;
  reg [HFH_LINES*HFH_SEQ_W-1:0] rec_restore_d;
  reg [HFH_LINES*HFH_TS_W-1:0] rec_time_d;
  reg [HFH_LINES-1:0] rec_gap_d;
  reg [HFH_LINES-1:0] rec_start_d;

  // NEXT STATE
  always @* begin : b_next
    integer l;

    rec_valid_d = rec_valid;
    rec_channel_d = rec_channel;
    rec_tag_d = rec_tag;
    rec_handle_d = rec_handle;
    rec_deliver_d = rec_deliver;
    rec_hold_d = rec_hold;
    rec_first_d = rec_first;
    rec_cancel_first_d = rec_cancel_first;
    rec_end_d = rec_end;
    rec_restore_d = rec_restore;
    rec_time_d = rec_time;
    rec_gap_d = rec_gap;
    rec_start_d = rec_start;

    for (l = 0; l < HFH_LINES; l = l + 1) begin
      if (fc_hit[l]) begin
        rec_valid_d[l] = 1'b0;
      end
      if (wr_set_record[l]) begin
        rec_valid_d[l] = 1'b1;
        rec_channel_d[l*HFH_CH_W+:HFH_CH_W] = wr_channel[l*HFH_CH_W+:HFH_CH_W];
        rec_tag_d[l*HFH_TAG_W+:HFH_TAG_W] = wr_tag[l*HFH_TAG_W+:HFH_TAG_W];
        rec_handle_d[l*HFH_HANDLE_W+:HFH_HANDLE_W] = wr_handle[l*HFH_HANDLE_W+:HFH_HANDLE_W];
        rec_deliver_d[l] = wr_direct[l];
        rec_hold_d[l] = 1'b0;
        rec_first_d[l] = wr_first[l];
        rec_cancel_first_d[l*HFH_SEQ_W+:HFH_SEQ_W] = wr_cancel_first[l*HFH_SEQ_W+:HFH_SEQ_W];
        rec_end_d[l*HFH_SEQ_W+:HFH_SEQ_W] = wr_end[l*HFH_SEQ_W+:HFH_SEQ_W];
        rec_restore_d[l*HFH_SEQ_W+:HFH_SEQ_W] = wr_restore[l*HFH_SEQ_W+:HFH_SEQ_W];
        rec_time_d[l*HFH_TS_W+:HFH_TS_W] = wr_time[l*HFH_TS_W+:HFH_TS_W];
        rec_gap_d[l] = wr_gap[l];
        rec_start_d[l] = wr_start[l];
      end

      // A hold candidate released with its check open takes the record of its line.
      if (wr_cand_record[l]) begin
        rec_valid_d[l] = 1'b1;
        rec_channel_d[l*HFH_CH_W+:HFH_CH_W] = wr_channel[0+:HFH_CH_W];
        rec_tag_d[l*HFH_TAG_W+:HFH_TAG_W] = wr_cand_tag;
        rec_handle_d[l*HFH_HANDLE_W+:HFH_HANDLE_W] = wr_handle[0+:HFH_HANDLE_W];
        rec_deliver_d[l] = 1'b0;
        rec_hold_d[l] = 1'b1;
        rec_first_d[l] = 1'b0;
        rec_cancel_first_d[l*HFH_SEQ_W+:HFH_SEQ_W] = wr_cancel_first[0+:HFH_SEQ_W];
        rec_end_d[l*HFH_SEQ_W+:HFH_SEQ_W] = wr_end[0+:HFH_SEQ_W];
        rec_restore_d[l*HFH_SEQ_W+:HFH_SEQ_W] = wr_restore[0+:HFH_SEQ_W];
        rec_time_d[l*HFH_TS_W+:HFH_TS_W] = wr_time[0+:HFH_TS_W];
        rec_gap_d[l] = wr_gap[0];
        rec_start_d[l] = wr_start[0];
      end

      // A diverted winner ends where its lane stopped.
      if (divert_record[l]) begin
        rec_end_d[l*HFH_SEQ_W+:HFH_SEQ_W] = divert_value;
      end
    end
  end

  // REGISTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_valid <= {HFH_LINES{1'b0}};
      rec_channel <= {(HFH_LINES * HFH_CH_W) {1'b0}};
      rec_tag <= {(HFH_LINES * HFH_TAG_W) {1'b0}};
      rec_handle <= {(HFH_LINES * HFH_HANDLE_W) {1'b0}};
      rec_deliver <= {HFH_LINES{1'b0}};
      rec_hold <= {HFH_LINES{1'b0}};
      rec_first <= {HFH_LINES{1'b0}};
      rec_cancel_first <= {(HFH_LINES * HFH_SEQ_W) {1'b0}};
      rec_end <= {(HFH_LINES * HFH_SEQ_W) {1'b0}};
      rec_restore <= {(HFH_LINES * HFH_SEQ_W) {1'b0}};
      rec_time <= {(HFH_LINES * HFH_TS_W) {1'b0}};
      rec_gap <= {HFH_LINES{1'b0}};
      rec_start <= {HFH_LINES{1'b0}};
    end else if (clear) begin
      rec_valid <= {HFH_LINES{1'b0}};
    end else begin
      rec_valid <= rec_valid_d;
      rec_channel <= rec_channel_d;
      rec_tag <= rec_tag_d;
      rec_handle <= rec_handle_d;
      rec_deliver <= rec_deliver_d;
      rec_hold <= rec_hold_d;
      rec_first <= rec_first_d;
      rec_cancel_first <= rec_cancel_first_d;
      rec_end <= rec_end_d;
      rec_restore <= rec_restore_d;
      rec_time <= rec_time_d;
      rec_gap <= rec_gap_d;
      rec_start <= rec_start_d;
    end
  end

endmodule
