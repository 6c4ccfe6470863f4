// Hold source requests: placements and frees of the registers and the admission queues.

module hfh_hold_requests (
    clk,
    rst_n,
    clear,
    want_place,
    want_free,
    early_free,
    slot_shadow,
    slot_new,
    slot_after,
    slot_divert,
    slot_handle,
    slot_channel,
    slot_first,
    slot_end,
    slot_count,
    slot_index,
    slot_top,
    slot_plen,
    slot_poff,
    slot_moff,
    slot_lenfmt,
    slot_seqw,
    slot_time,
    slot_flags,
    slot_winner,
    slot_report,
    queue_push,
    queue_push_bad,
    queue_push_reported,
    queue_wait_next,
    admit_valid,
    admit_divert,
    admit_index,
    queue_queued,
    queue_kept,
    queue_kept_channel,
    withhold,
    place_taken,
    free_taken,
    place_valid,
    place_ready,
    place_handle,
    place_channel,
    place_first,
    place_index,
    place_end,
    place_count,
    place_top,
    place_plen,
    place_poff,
    place_moff,
    place_lenfmt,
    place_seqw,
    place_time,
    place_flags,
    place_shadow,
    place_new,
    place_after,
    place_winner,
    place_report,
    shadow_ready,
    free_valid,
    free_ready,
    free_handle
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hfh_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam S = HFH_SOURCES;
  localparam H_W = HFH_HANDLE_W;
  localparam SRC_W = 3;

  input wire clk;
  input wire rst_n;
  input wire clear;

  // SETTLED REGISTERS
  input wire [S-1:0] want_place;
  input wire [S-1:0] want_free;
  input wire [S-1:0] early_free;  // direct packet admitted whole, freed before its check
  input wire [S-1:0] slot_shadow;
  input wire [S-1:0] slot_new;
  input wire [S-1:0] slot_after;
  input wire [S-1:0] slot_divert;
  input wire [S*H_W-1:0] slot_handle;
  input wire [S*HFH_CH_W-1:0] slot_channel;
  input wire [S*HFH_SEQ_W-1:0] slot_first;
  input wire [S*HFH_SEQ_W-1:0] slot_end;
  input wire [S*HFH_CNT_W-1:0] slot_count;
  input wire [S*HFH_CNT_W-1:0] slot_index;
  input wire [S*3-1:0] slot_top;
  input wire [S*HFH_PLEN_W-1:0] slot_plen;
  input wire [S*HFH_POFF_W-1:0] slot_poff;
  input wire [S*HFH_MOFF_W-1:0] slot_moff;
  input wire [S*4-1:0] slot_lenfmt;
  input wire [S*4-1:0] slot_seqw;
  input wire [S*HFH_TS_W-1:0] slot_time;
  input wire [S*3-1:0] slot_flags;
  input wire [S*H_W-1:0] slot_winner;
  input wire [S-1:0] slot_report;  // a shadow or former shadow not yet reported lost

  // ADMISSION QUEUES
  input wire [S-1:0] queue_push;  // the register's packet moves to the queue
  input wire [S-1:0] queue_push_bad;
  input wire [S-1:0] queue_push_reported;  // with the register's report
  input wire [S-1:0] queue_wait_next;  // the register waits for a report next cycle
  input wire [S-1:0] admit_valid;
  input wire [S-1:0] admit_divert;
  input wire [S*HFH_CNT_W-1:0] admit_index;
  output wire [S-1:0] queue_queued;  // the report belongs to a queued packet
  output wire [S-1:0] queue_kept;  // a queued diverted packet waits for its placement
  output wire [S*HFH_CH_W-1:0] queue_kept_channel;
  output wire [S-1:0] withhold;  // keep the source's ready handle back

  // REQUESTS TAKEN FROM THE REGISTERS
  output wire [S-1:0] place_taken;
  output wire [S-1:0] free_taken;

  // PLACEMENTS AND FREES
  output wire place_valid;
  input wire place_ready;
  output wire [H_W-1:0] place_handle;
  output wire [HFH_CH_W-1:0] place_channel;
  output wire [HFH_SEQ_W-1:0] place_first;
  output wire [HFH_CNT_W-1:0] place_index;
  output wire [HFH_SEQ_W-1:0] place_end;
  output wire [HFH_CNT_W-1:0] place_count;
  output wire [2:0] place_top;
  output wire [HFH_PLEN_W-1:0] place_plen;
  output wire [HFH_POFF_W-1:0] place_poff;
  output wire [HFH_MOFF_W-1:0] place_moff;
  output wire [3:0] place_lenfmt;
  output wire [3:0] place_seqw;
  output wire [HFH_TS_W-1:0] place_time;
  output wire [2:0] place_flags;
  output wire place_shadow;  // the request goes to the shadow table
  output wire place_new;  // a packet of a new session
  output wire place_after;
  output wire [H_W-1:0] place_winner;
  output wire place_report;
  input wire shadow_ready;
  output wire free_valid;
  input wire free_ready;
  output wire [H_W-1:0] free_handle;

  // PICKS
  // One placement and one free are taken per cycle, lowest source first.
  reg [S-1:0] place_pick;
  reg [S-1:0] free_pick;
  reg [SRC_W-1:0] place_src;
  reg [SRC_W-1:0] free_src;

  always @* begin : b_pick
    integer g;

    place_pick = {S{1'b0}};
    free_pick  = {S{1'b0}};
    place_src  = {SRC_W{1'b0}};
    free_src   = {SRC_W{1'b0}};
    for (g = S - 1; g >= 0; g = g - 1) begin
      if (want_place[g]) begin
        place_pick = {S{1'b0}};
        place_pick[g] = 1'b1;
        place_src = g[SRC_W-1:0];
      end
      if (want_free[g] || early_free[g]) begin
        free_pick = {S{1'b0}};
        free_pick[g] = 1'b1;
        free_src = g[SRC_W-1:0];
      end
    end
  end

  // ADMISSION QUEUES
  // A direct packet whose lane has not reported when its source decides the next kept
  // packet moves to its source's queue, because a lane that lags behind a packet of many
  // short messages can report long after the packet's check.
  localparam AQ_W = H_W + HFH_CH_W + 2 * HFH_SEQ_W + HFH_CNT_W + 3 + HFH_PLEN_W + HFH_POFF_W +
      HFH_MOFF_W + 4 + 4 + HFH_TS_W + 1;

  reg [S*AQ_W-1:0] queue_push_data;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [S-1:0] queue_full;  // read by the bound checker
  /* verilator lint_on UNUSEDSIGNAL */
  wire queue_place_valid;
  wire [AQ_W-1:0] queue_place_data;
  wire [HFH_CNT_W-1:0] queue_place_index;
  wire queue_free_valid;
  wire [H_W-1:0] queue_free_handle;

  always @* begin : b_queue_push
    integer g;

    for (g = 0; g < S; g = g + 1) begin
      queue_push_data[g*AQ_W+:AQ_W] = {
        slot_handle[g*H_W+:H_W],
        slot_channel[g*HFH_CH_W+:HFH_CH_W],
        slot_first[g*HFH_SEQ_W+:HFH_SEQ_W],
        slot_end[g*HFH_SEQ_W+:HFH_SEQ_W],
        slot_count[g*HFH_CNT_W+:HFH_CNT_W],
        slot_top[g*3+:3],
        slot_plen[g*HFH_PLEN_W+:HFH_PLEN_W],
        slot_poff[g*HFH_POFF_W+:HFH_POFF_W],
        slot_moff[g*HFH_MOFF_W+:HFH_MOFF_W],
        slot_lenfmt[g*4+:4],
        slot_seqw[g*4+:4],
        slot_time[g*HFH_TS_W+:HFH_TS_W],
        slot_flags[g*3+2]
      };
    end
  end

  hfh_hold_admit #(
      .DATA_W(AQ_W)
  ) u_admit (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (clear),
      .push_valid   (queue_push),
      .push_data    (queue_push_data),
      .push_bad     (queue_push_bad),
      .push_reported(queue_push_reported),
      .push_divert  (slot_divert),
      .push_index   (slot_index),
      .wait_next    (queue_wait_next),
      .admit_valid  (admit_valid),
      .admit_divert (admit_divert),
      .admit_index  (admit_index),
      .queued       (queue_queued),
      .full         (queue_full),
      .withhold     (withhold),
      .kept         (queue_kept),
      .kept_channel (queue_kept_channel),
      .place_valid  (queue_place_valid),
      .place_ready  (place_ready),
      .place_data   (queue_place_data),
      .place_index  (queue_place_index),
      .free_valid   (queue_free_valid),
      .free_ready   (free_ready),
      .free_handle  (queue_free_handle)
  );

  wire [H_W-1:0] q_handle;
  wire [HFH_CH_W-1:0] q_channel;
  wire [HFH_SEQ_W-1:0] q_first;
  wire [HFH_SEQ_W-1:0] q_end;
  wire [HFH_CNT_W-1:0] q_count;
  wire [2:0] q_top;
  wire [HFH_PLEN_W-1:0] q_plen;
  wire [HFH_POFF_W-1:0] q_poff;
  wire [HFH_MOFF_W-1:0] q_moff;
  wire [3:0] q_lenfmt;
  wire [3:0] q_seqw;
  wire [HFH_TS_W-1:0] q_time;
  wire q_recovered;

  assign {q_handle, q_channel, q_first, q_end, q_count, q_top, q_plen, q_poff, q_moff, q_lenfmt,
          q_seqw, q_time, q_recovered} = queue_place_data;

  // REQUEST OUTPUTS
  // Queued packets are older than the registers of their sources and go first.
  wire [SRC_W-1:0] p = place_src;

  assign place_valid = queue_place_valid || (|place_pick);
  assign place_handle = queue_place_valid ? q_handle : slot_handle[p*H_W+:H_W];
  assign place_channel = queue_place_valid ? q_channel : slot_channel[p*HFH_CH_W+:HFH_CH_W];
  assign place_first = queue_place_valid ? q_first : slot_first[p*HFH_SEQ_W+:HFH_SEQ_W];
  assign place_index = queue_place_valid ? queue_place_index :
      slot_divert[p] ? slot_index[p*HFH_CNT_W+:HFH_CNT_W] : {HFH_CNT_W{1'b0}};
  assign place_end = queue_place_valid ? q_end : slot_end[p*HFH_SEQ_W+:HFH_SEQ_W];
  assign place_count = queue_place_valid ? q_count : slot_count[p*HFH_CNT_W+:HFH_CNT_W];
  assign place_top = queue_place_valid ? q_top : slot_top[p*3+:3];
  assign place_plen = queue_place_valid ? q_plen : slot_plen[p*HFH_PLEN_W+:HFH_PLEN_W];
  assign place_poff = queue_place_valid ? q_poff : slot_poff[p*HFH_POFF_W+:HFH_POFF_W];
  assign place_moff = queue_place_valid ? q_moff : slot_moff[p*HFH_MOFF_W+:HFH_MOFF_W];
  assign place_lenfmt = queue_place_valid ? q_lenfmt : slot_lenfmt[p*4+:4];
  assign place_seqw = queue_place_valid ? q_seqw : slot_seqw[p*4+:4];
  assign place_time = queue_place_valid ? q_time : slot_time[p*HFH_TS_W+:HFH_TS_W];
  assign place_flags = queue_place_valid ? {q_recovered, 2'b00} : slot_flags[p*3+:3];
  assign place_shadow = !queue_place_valid && slot_shadow[p] && shadow_ready;
  assign place_winner = slot_winner[p*H_W+:H_W];
  assign place_report = !queue_place_valid && slot_report[p];
  assign place_new = !queue_place_valid && slot_new[p];
  assign place_after = slot_after[p];
  assign free_valid = queue_free_valid || (|free_pick);
  assign free_handle = queue_free_valid ? queue_free_handle : slot_handle[free_src*H_W+:H_W];

  assign place_taken = place_pick & {S{place_ready && !queue_place_valid}};
  assign free_taken = free_pick & {S{free_ready && !queue_free_valid}};

endmodule
