// Per-channel sequence state, the channel reset and the state read ports of the arbiter.

module hfh_arb_state (
    clk,
    rst_n,
    clear,
    read0_channel,
    read0_session,
    read0_expect,
    read0_restore,
    read0_rx_channel,
    read0_fix_channel,
    read0_cand_channel,
    read0_fix_take,
    read0_cand_take,
    read1_channel,
    read1_session,
    read1_valid,
    read1_gap,
    read1_start,
    read1_cur,
    read1_prev,
    read1_prev_ok,
    read1_phase,
    read1_wait,
    read1_busy,
    read1_lane,
    read1_resetting,
    read1_full,
    read1_slot_eq,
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
    rec_start,
    fc_hit,
    fc_bad,
    wr_channel,
    wr_direct,
    wr_fix,
    wr_commit,
    wr_set_record,
    wr_first,
    wr_advance,
    wr_wait_start,
    wr_sess_set,
    wr_sess_cur,
    wr_sess_prev,
    wr_sess_prev_ok,
    wr_sess_phase,
    wr_sess_wait,
    wr_end,
    wr_session,
    wr_tag,
    wr_time,
    wr_cancel_first,
    wr_restore,
    wr_gap,
    wr_start,
    wr_handle,
    wr_cand,
    wr_cand_record,
    wr_cand_tag,
    divert_apply,
    divert_channel,
    divert_value,
    divert_gap,
    divert_first,
    rec_shadowed,
    promote_drop,
    promote_fail,
    lost_drop,
    lost_drop_channel,
    lost_wake,
    lost_wake_channel,
    chan_promote,
    lost_channel,
    lost_promote,
    divert_record,
    new_commit,
    new_drop,
    kept_channel,
    kept_open,
    msg_done_valid,
    msg_done_channel,
    chan_rst_valid,
    chan_rst_channel,
    chan_rst_busy,
    chan_clear_valid,
    chan_clear_channel,
    chan_count,
    stat_channel,
    stat_expect,
    stat_state,
    sess_rd_channel,
    sess_rd_session,
    exp_channel,
    exp_value,
    wake
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hfh_defs.vh"
  `include "hfh_arb_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Channels kept in state; smaller only for formal runs
  parameter integer CHANNELS = HFH_CHANNELS;

  localparam SLOT_W = 2;
  localparam PKT_W = 8;  // packets of one channel in the lanes
  localparam [PKT_W-1:0] PKT_SAT = 8'd7;

  input wire clk;
  input wire rst_n;
  input wire clear;

  // READ PORTS
  input wire [HFH_LINES*HFH_CH_W-1:0] read0_channel;
  input wire [HFH_LINES*HFH_SESS_W-1:0] read0_session;
  output reg [HFH_LINES*HFH_SEQ_W-1:0] read0_expect;
  output reg [HFH_LINES*HFH_SEQ_W-1:0] read0_restore;
  input wire [HFH_CH_W-1:0] read0_rx_channel;  // line 0 header, before slot 0 sharing
  input wire [HFH_CH_W-1:0] read0_fix_channel;
  input wire [HFH_CH_W-1:0] read0_cand_channel;
  input wire read0_fix_take;  // slot 0 takes the rebuilt header
  input wire read0_cand_take;  // slot 0 takes the hold candidate
  input wire [HFH_LINES*HFH_CH_W-1:0] read1_channel;
  input wire [HFH_LINES*HFH_SESS_W-1:0] read1_session;
  output wire [HFH_LINES-1:0] read1_valid;
  output wire [HFH_LINES-1:0] read1_gap;
  output wire [HFH_LINES-1:0] read1_start;
  output wire [HFH_LINES*SLOT_W-1:0] read1_cur;
  output wire [HFH_LINES*SLOT_W-1:0] read1_prev;
  output wire [HFH_LINES-1:0] read1_prev_ok;
  output wire [HFH_LINES*HFH_PH_W-1:0] read1_phase;
  output wire [HFH_LINES*SLOT_W-1:0] read1_wait;
  output wire [HFH_LINES-1:0] read1_busy;
  output wire [HFH_LINES*HFH_LANE_W-1:0] read1_lane;
  output reg [HFH_LINES-1:0] read1_resetting;
  output wire [HFH_LINES-1:0] read1_full;  // packets in the lanes at the count's limit
  output wire [HFH_LINES*3-1:0] read1_slot_eq;

  // PENDING-WINNER RECORDS
  output wire [HFH_LINES-1:0] rec_valid;
  output wire [HFH_LINES*HFH_CH_W-1:0] rec_channel;
  output wire [HFH_LINES*HFH_TAG_W-1:0] rec_tag;
  output wire [HFH_LINES*HFH_HANDLE_W-1:0] rec_handle;
  output wire [HFH_LINES-1:0] rec_deliver;  // direct packet, its check goes to the lane
  output wire [HFH_LINES-1:0] rec_hold;  // released from hold, its check goes to hold
  output wire [HFH_LINES-1:0] rec_first;  // first packet after a reset
  output wire [HFH_LINES*HFH_SEQ_W-1:0] rec_cancel_first;
  output wire [HFH_LINES*HFH_SEQ_W-1:0] rec_end;
  output wire [HFH_LINES*HFH_SEQ_W-1:0] rec_restore;
  output wire [HFH_LINES*HFH_TS_W-1:0] rec_time;
  output wire [HFH_LINES-1:0] rec_gap;
  output wire [HFH_LINES-1:0] rec_start;

  // UPDATES
  input wire [HFH_LINES-1:0] fc_hit;
  input wire [HFH_LINES-1:0] fc_bad;
  input wire [HFH_LINES*HFH_CH_W-1:0] wr_channel;
  input wire [HFH_LINES-1:0] wr_direct;
  input wire wr_fix;  // header 0 is a rebuilt packet on the fix lane
  input wire [HFH_LINES-1:0] wr_commit;
  input wire [HFH_LINES-1:0] wr_set_record;
  input wire [HFH_LINES-1:0] wr_first;
  input wire [HFH_LINES-1:0] wr_advance;
  input wire [HFH_LINES-1:0] wr_wait_start;  // session goes to slot wr_sess_wait
  input wire [HFH_LINES-1:0] wr_sess_set;
  input wire [HFH_LINES*SLOT_W-1:0] wr_sess_cur;
  input wire [HFH_LINES*SLOT_W-1:0] wr_sess_prev;
  input wire [HFH_LINES-1:0] wr_sess_prev_ok;
  input wire [HFH_LINES*HFH_PH_W-1:0] wr_sess_phase;
  input wire [HFH_LINES*SLOT_W-1:0] wr_sess_wait;
  input wire [HFH_LINES*HFH_SEQ_W-1:0] wr_end;
  input wire [HFH_LINES*HFH_SESS_W-1:0] wr_session;
  input wire [HFH_LINES*HFH_TAG_W-1:0] wr_tag;
  input wire [HFH_LINES*HFH_TS_W-1:0] wr_time;
  input wire [HFH_LINES*HFH_SEQ_W-1:0] wr_cancel_first;
  input wire [HFH_LINES*HFH_SEQ_W-1:0] wr_restore;
  input wire [HFH_LINES-1:0] wr_gap;
  input wire [HFH_LINES-1:0] wr_start;
  input wire [HFH_LINES*HFH_HANDLE_W-1:0] wr_handle;
  input wire wr_cand;  // header 0 is a hold candidate on the hold lane
  input wire [HFH_LINES-1:0] wr_cand_record;  // the candidate's record goes to this line
  input wire [HFH_TAG_W-1:0] wr_cand_tag;
  input wire divert_apply;
  input wire [HFH_CH_W-1:0] divert_channel;
  input wire [HFH_SEQ_W-1:0] divert_value;
  input wire divert_gap;
  input wire divert_first;  // the diversion starts a promotion
  input wire [HFH_LINES-1:0] rec_shadowed;  // the winner in record l keeps a shadow
  input wire [HFH_LINES-1:0] promote_drop;  // the last tentative shadow of line l's channel failed
  input wire [HFH_LINES-1:0] promote_fail;  // a promoted shadow of line l failed
  input wire lost_drop;  // the last tentative shadow of a channel was reported lost
  input wire [HFH_CH_W-1:0] lost_drop_channel;
  input wire lost_wake;  // a promoted shadow was reported lost
  input wire [HFH_CH_W-1:0] lost_wake_channel;
  output reg [CHANNELS-1:0] chan_promote;  // phase promotion, header writes applied
  input wire [HFH_CH_W-1:0] lost_channel;  // channel of a lost report on entry
  output wire lost_promote;  // that channel's promotion bit one cycle later
  input wire [HFH_LINES-1:0] divert_record;  // record whose end moves with E
  input wire [HFH_LINES-1:0] new_commit;  // good check of line l's new-session packet
  input wire [HFH_LINES-1:0] new_drop;  // the channel's last open new-session packet failed
  input wire [HFH_LINES*HFH_CH_W-1:0] kept_channel;
  input wire [HFH_LINES-1:0] kept_open;  // kept packet of line l with its check open
  input wire [HFH_LANES-1:0] msg_done_valid;
  input wire [HFH_LANES*HFH_CH_W-1:0] msg_done_channel;

  // CHANNEL RESET AND STATUS
  input wire chan_rst_valid;
  input wire [HFH_CH_W-1:0] chan_rst_channel;
  output wire chan_rst_busy;
  output wire chan_clear_valid;
  output wire [HFH_CH_W-1:0] chan_clear_channel;
  output wire [CHANNELS*PKT_W-1:0] chan_count;
  input wire [HFH_CH_W-1:0] stat_channel;
  output wire [HFH_SEQ_W-1:0] stat_expect;
  output wire [7:0] stat_state;
  input wire [HFH_CH_W-1:0] sess_rd_channel;
  output reg [HFH_SESS_W-1:0] sess_rd_session;
  input wire [HFH_CH_W-1:0] exp_channel;
  output reg [HFH_SEQ_W-1:0] exp_value;
  output reg [CHANNELS-1:0] wake;  // E, the pending winner or the lane count changed

  // CHANNEL STATE
  wire [CHANNELS-1:0] valid_q;
  wire [CHANNELS*HFH_SEQ_W-1:0] expect_q;
  wire [CHANNELS*HFH_SESS_W-1:0] slot0_q;
  wire [CHANNELS*HFH_SESS_W-1:0] slot1_q;
  wire [CHANNELS*HFH_SESS_W-1:0] slot2_q;
  wire [CHANNELS*SLOT_W-1:0] cur_q;
  wire [CHANNELS*SLOT_W-1:0] prev_q;
  wire [CHANNELS-1:0] prev_ok_q;
  wire [CHANNELS*HFH_PH_W-1:0] phase_q;
  wire [CHANNELS*SLOT_W-1:0] wait_q;
  wire [CHANNELS-1:0] gap_q;
  wire [CHANNELS-1:0] start_q;
  wire [CHANNELS*PKT_W-1:0] count_q;
  wire [CHANNELS*HFH_LANE_W-1:0] lane_q;

  // State with the header writes of the cycle before applied
  wire [CHANNELS-1:0] valid_w;
  wire [CHANNELS*HFH_SEQ_W-1:0] expect_w;
  wire [CHANNELS*HFH_SESS_W-1:0] slot0_w;
  wire [CHANNELS*HFH_SESS_W-1:0] slot1_w;
  wire [CHANNELS*HFH_SESS_W-1:0] slot2_w;
  wire [CHANNELS*SLOT_W-1:0] cur_w;
  wire [CHANNELS*SLOT_W-1:0] prev_w;
  wire [CHANNELS-1:0] prev_ok_w;
  wire [CHANNELS*HFH_PH_W-1:0] phase_w;
  wire [CHANNELS*SLOT_W-1:0] wait_w;
  wire [CHANNELS-1:0] gap_w;
  wire [CHANNELS-1:0] start_w;
  wire [CHANNELS*PKT_W-1:0] count_w;
  wire [CHANNELS*HFH_LANE_W-1:0] lane_w;

  reg reset_active_q;
  reg [HFH_CH_W-1:0] reset_channel_q;
  reg clear_valid_q;
  reg [HFH_CH_W-1:0] clear_channel_q;
  reg [HFH_SEQ_W-1:0] stat_expect_q;
  reg [7:0] stat_state_q;

  reg reset_active_d;
  reg [HFH_CH_W-1:0] reset_channel_d;
  reg reset_done;
  reg reset_pending;

  reg stat_pending;
  reg [PKT_W-1:0] stat_count;
  reg [HFH_SEQ_W-1:0] stat_value;
  reg stat_valid;

  // PACKETS FINISHED IN THE LANES
  reg [CHANNELS*3-1:0] down_count;  // msg_done events of channel c in this cycle
  reg [2:0] count_down;

  always @* begin : b_down
    integer i;
    integer c;

    count_down = 3'd0;
    for (c = 0; c < CHANNELS; c = c + 1) begin
      count_down = 3'd0;
      for (i = 0; i < HFH_LANES; i = i + 1) begin
        count_down = count_down + {2'd0, msg_done_valid[i] &&
            msg_done_channel[i*HFH_CH_W+:HFH_CH_W] == c[HFH_CH_W-1:0]};
      end
      down_count[c*3+:3] = count_down;
    end
  end

  // HEADER WRITES OF THE CYCLE BEFORE
  // Header writes are registered and applied one cycle later, so the late stage 1
  // decisions reach only the registers of hfh_arb_wb and never the 64 entries. Every read
  // below sees the state with them applied.
  hfh_arb_wb #(
      .CHANNELS(CHANNELS)
  ) u_wb (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (clear),
      .wr_channel     (wr_channel),
      .wr_direct      (wr_direct),
      .wr_fix         (wr_fix),
      .wr_cand        (wr_cand),
      .wr_commit      (wr_commit),
      .wr_first       (wr_first),
      .wr_advance     (wr_advance),
      .wr_wait_start  (wr_wait_start),
      .wr_sess_set    (wr_sess_set),
      .wr_sess_cur    (wr_sess_cur),
      .wr_sess_prev   (wr_sess_prev),
      .wr_sess_prev_ok(wr_sess_prev_ok),
      .wr_sess_phase  (wr_sess_phase),
      .wr_sess_wait   (wr_sess_wait),
      .wr_end         (wr_end),
      .wr_session     (wr_session),
      .valid_q        (valid_q),
      .expect_q       (expect_q),
      .slot0_q        (slot0_q),
      .slot1_q        (slot1_q),
      .slot2_q        (slot2_q),
      .cur_q          (cur_q),
      .prev_q         (prev_q),
      .prev_ok_q      (prev_ok_q),
      .phase_q        (phase_q),
      .wait_q         (wait_q),
      .gap_q          (gap_q),
      .start_q        (start_q),
      .count_q        (count_q),
      .lane_q         (lane_q),
      .valid_w        (valid_w),
      .expect_w       (expect_w),
      .slot0_w        (slot0_w),
      .slot1_w        (slot1_w),
      .slot2_w        (slot2_w),
      .cur_w          (cur_w),
      .prev_w         (prev_w),
      .prev_ok_w      (prev_ok_w),
      .phase_w        (phase_w),
      .wait_w         (wait_w),
      .gap_w          (gap_w),
      .start_w        (start_w),
      .count_w        (count_w),
      .lane_w         (lane_w),
      .read0_channel  (read0_channel),
      .read0_session  (read0_session),
      .read1_session  (read1_session),
      .read1_slot_eq  (read1_slot_eq),
      .read1_valid    (read1_valid),
      .read1_gap      (read1_gap),
      .read1_start    (read1_start),
      .read1_cur      (read1_cur),
      .read1_prev     (read1_prev),
      .read1_prev_ok  (read1_prev_ok),
      .read1_phase    (read1_phase),
      .read1_wait     (read1_wait),
      .read1_busy     (read1_busy),
      .read1_lane     (read1_lane),
      .read1_full     (read1_full),
      .lost0_channel  (lost_channel),
      .lost1_promote  (lost_promote)
  );

  // REGISTERS AND NEXT STATE
  hfh_arb_table #(
      .CHANNELS(CHANNELS)
  ) u_table (
      .clk              (clk),
      .rst_n            (rst_n),
      .clear            (clear),
      .valid_w          (valid_w),
      .expect_w         (expect_w),
      .slot0_w          (slot0_w),
      .slot1_w          (slot1_w),
      .slot2_w          (slot2_w),
      .cur_w            (cur_w),
      .prev_w           (prev_w),
      .prev_ok_w        (prev_ok_w),
      .phase_w          (phase_w),
      .wait_w           (wait_w),
      .gap_w            (gap_w),
      .start_w          (start_w),
      .count_w          (count_w),
      .lane_w           (lane_w),
      .valid_q          (valid_q),
      .expect_q         (expect_q),
      .slot0_q          (slot0_q),
      .slot1_q          (slot1_q),
      .slot2_q          (slot2_q),
      .cur_q            (cur_q),
      .prev_q           (prev_q),
      .prev_ok_q        (prev_ok_q),
      .phase_q          (phase_q),
      .wait_q           (wait_q),
      .gap_q            (gap_q),
      .start_q          (start_q),
      .count_q          (count_q),
      .lane_q           (lane_q),
      .fc_hit           (fc_hit),
      .fc_bad           (fc_bad),
      .rec_channel      (rec_channel),
      .rec_first        (rec_first),
      .rec_restore      (rec_restore),
      .rec_gap          (rec_gap),
      .rec_start        (rec_start),
      .rec_shadowed     (rec_shadowed),
      .divert_apply     (divert_apply),
      .divert_channel   (divert_channel),
      .divert_value     (divert_value),
      .divert_gap       (divert_gap),
      .divert_first     (divert_first),
      .promote_drop     (promote_drop),
      .lost_drop        (lost_drop),
      .lost_drop_channel(lost_drop_channel),
      .new_commit       (new_commit),
      .new_drop         (new_drop),
      .kept_channel     (kept_channel),
      .down_count       (down_count),
      .reset_done       (reset_done),
      .reset_channel    (reset_channel_q)
  );

  // STAGE 0 READS
  // Slot 0 is shared late in the cycle, so line 0 reads E and the restore value for its
  // line header, the rebuilt header and the hold candidate alike, and the takes pick one
  // after the reads. The line's own channel select never waits for quiesce.
  reg [HFH_SEQ_W-1:0] line_expect;
  reg [HFH_SEQ_W-1:0] fix_expect;
  reg [HFH_SEQ_W-1:0] cand_expect;
  reg [HFH_SEQ_W-1:0] line_restore;
  reg [HFH_SEQ_W-1:0] fix_restore;
  reg [HFH_SEQ_W-1:0] cand_restore;
  reg [ HFH_CH_W-1:0] rd0;

  always @* begin : b_read0
    integer i;
    integer l;

    read0_expect  = {(HFH_LINES * HFH_SEQ_W) {1'b0}};
    read0_restore = {(HFH_LINES * HFH_SEQ_W) {1'b0}};
    for (i = 1; i < HFH_LINES; i = i + 1) begin
      rd0 = read0_channel[i*HFH_CH_W+:HFH_CH_W];
      read0_expect[i*HFH_SEQ_W+:HFH_SEQ_W] = expect_w[rd0*HFH_SEQ_W+:HFH_SEQ_W];
      for (l = 0; l < HFH_LINES; l = l + 1) begin
        if (rec_valid[l] && rec_channel[l*HFH_CH_W+:HFH_CH_W] == rd0) begin
          read0_restore[i*HFH_SEQ_W+:HFH_SEQ_W] = rec_restore[l*HFH_SEQ_W+:HFH_SEQ_W];
        end
      end
    end

    // Line 0
    line_expect  = expect_w[read0_rx_channel*HFH_SEQ_W+:HFH_SEQ_W];
    fix_expect   = expect_w[read0_fix_channel*HFH_SEQ_W+:HFH_SEQ_W];
    cand_expect  = expect_w[read0_cand_channel*HFH_SEQ_W+:HFH_SEQ_W];
    line_restore = {HFH_SEQ_W{1'b0}};
    fix_restore  = {HFH_SEQ_W{1'b0}};
    cand_restore = {HFH_SEQ_W{1'b0}};
    for (l = 0; l < HFH_LINES; l = l + 1) begin
      if (rec_valid[l] && rec_channel[l*HFH_CH_W+:HFH_CH_W] == read0_rx_channel) begin
        line_restore = rec_restore[l*HFH_SEQ_W+:HFH_SEQ_W];
      end
      if (rec_valid[l] && rec_channel[l*HFH_CH_W+:HFH_CH_W] == read0_fix_channel) begin
        fix_restore = rec_restore[l*HFH_SEQ_W+:HFH_SEQ_W];
      end
      if (rec_valid[l] && rec_channel[l*HFH_CH_W+:HFH_CH_W] == read0_cand_channel) begin
        cand_restore = rec_restore[l*HFH_SEQ_W+:HFH_SEQ_W];
      end
    end
    if (read0_cand_take) begin
      read0_expect[0+:HFH_SEQ_W]  = cand_expect;
      read0_restore[0+:HFH_SEQ_W] = cand_restore;
    end else if (read0_fix_take) begin
      read0_expect[0+:HFH_SEQ_W]  = fix_expect;
      read0_restore[0+:HFH_SEQ_W] = fix_restore;
    end else begin
      read0_expect[0+:HFH_SEQ_W]  = line_expect;
      read0_restore[0+:HFH_SEQ_W] = line_restore;
    end
  end

  // STAGE 1 RESET FLAG
  always @* begin : b_read1_resetting
    integer i;

    for (i = 0; i < HFH_LINES; i = i + 1) begin
      read1_resetting[i] = reset_active_q &&
          (read1_channel[i*HFH_CH_W+:HFH_CH_W] == reset_channel_q);
    end
  end

  // CHANNEL RESET PROGRESS
  always @* begin : b_reset_progress
    integer l;

    reset_pending = count_w[reset_channel_q*PKT_W+:PKT_W] != {PKT_W{1'b0}};
    for (l = 0; l < HFH_LINES; l = l + 1) begin
      if (rec_valid[l] && rec_channel[l*HFH_CH_W+:HFH_CH_W] == reset_channel_q) begin
        reset_pending = 1'b1;
      end
      if (kept_open[l] && kept_channel[l*HFH_CH_W+:HFH_CH_W] == reset_channel_q) begin
        reset_pending = 1'b1;
      end
    end
    reset_done = reset_active_q && !reset_pending;
  end

  always @* begin : b_reset_next
    reset_active_d  = reset_active_q;
    reset_channel_d = reset_channel_q;
    if (reset_done) begin
      reset_active_d = 1'b0;
    end
    if (chan_rst_valid && !reset_active_q) begin
      reset_active_d  = 1'b1;
      reset_channel_d = chan_rst_channel;
    end
  end

  // STATUS
  always @* begin : b_status
    integer l;

    stat_pending = 1'b0;
    for (l = 0; l < HFH_LINES; l = l + 1) begin
      if (rec_valid[l] && rec_channel[l*HFH_CH_W+:HFH_CH_W] == stat_channel) begin
        stat_pending = 1'b1;
      end
    end
    stat_count = count_w[stat_channel*PKT_W+:PKT_W];
    stat_value = expect_w[stat_channel*HFH_SEQ_W+:HFH_SEQ_W];
    stat_valid = valid_w[stat_channel];
  end

  // REGISTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_active_q <= 1'b0;
      reset_channel_q <= {HFH_CH_W{1'b0}};
      clear_valid_q <= 1'b0;
      clear_channel_q <= {HFH_CH_W{1'b0}};
      stat_expect_q <= {HFH_SEQ_W{1'b0}};
      stat_state_q <= 8'd0;
    end else if (clear) begin
      reset_active_q <= 1'b0;
      clear_valid_q  <= 1'b0;
      stat_expect_q  <= {HFH_SEQ_W{1'b0}};
      stat_state_q   <= 8'd0;
    end else begin
      reset_active_q <= reset_active_d;
      reset_channel_q <= reset_channel_d;
      clear_valid_q <= reset_done;
      clear_channel_q <= reset_channel_q;
      stat_expect_q <= stat_value;
      stat_state_q <= {
        2'b00,
        (stat_count > PKT_SAT) ? PKT_SAT[2:0] : stat_count[2:0],
        stat_pending,
        reset_active_q && (reset_channel_q == stat_channel),
        stat_valid
      };
    end
  end

  // PENDING-WINNER RECORDS
  hfh_arb_rec u_rec (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (clear),
      .fc_hit          (fc_hit),
      .wr_channel      (wr_channel),
      .wr_direct       (wr_direct),
      .wr_set_record   (wr_set_record),
      .wr_first        (wr_first),
      .wr_tag          (wr_tag),
      .wr_handle       (wr_handle),
      .wr_cancel_first (wr_cancel_first),
      .wr_end          (wr_end),
      .wr_restore      (wr_restore),
      .wr_time         (wr_time),
      .wr_gap          (wr_gap),
      .wr_start        (wr_start),
      .wr_cand_record  (wr_cand_record),
      .wr_cand_tag     (wr_cand_tag),
      .divert_record   (divert_record),
      .divert_value    (divert_value),
      .rec_valid       (rec_valid),
      .rec_channel     (rec_channel),
      .rec_tag         (rec_tag),
      .rec_handle      (rec_handle),
      .rec_deliver     (rec_deliver),
      .rec_hold        (rec_hold),
      .rec_first       (rec_first),
      .rec_cancel_first(rec_cancel_first),
      .rec_end         (rec_end),
      .rec_restore     (rec_restore),
      .rec_time        (rec_time),
      .rec_gap         (rec_gap),
      .rec_start       (rec_start)
  );

  // E READ AND WAKE-UPS
  // The writers of a cycle are registered with their channels and decoded in the next
  // cycle, so the wake-up is not behind the stage 1 next-state logic.
  localparam WAKERS = 3 * HFH_LINES + HFH_LANES + 2;

  reg [WAKERS-1:0] waker_q;
  reg [WAKERS*HFH_CH_W-1:0] waker_channel_q;

  always @(posedge clk or negedge rst_n) begin : b_wakers
    integer l;

    if (!rst_n) begin
      waker_q   <= {WAKERS{1'b0}};
      exp_value <= {HFH_SEQ_W{1'b0}};
    end else if (clear) begin
      waker_q   <= {WAKERS{1'b0}};
      exp_value <= {HFH_SEQ_W{1'b0}};
    end else begin
      for (l = 0; l < HFH_LINES; l = l + 1) begin
        waker_q[l] <= wr_commit[l] || wr_direct[l] || wr_set_record[l] ||
            (l == 0 && |wr_cand_record);
        waker_q[HFH_LINES+l] <= fc_hit[l];
      end
      waker_q[2*HFH_LINES+:HFH_LANES] <= msg_done_valid;
      waker_q[2*HFH_LINES+HFH_LANES+:HFH_LINES] <= promote_fail;
      waker_q[WAKERS-2] <= divert_apply;
      waker_q[WAKERS-1] <= lost_wake;
      exp_value <= expect_w[exp_channel*HFH_SEQ_W+:HFH_SEQ_W];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waker_channel_q <= {(WAKERS * HFH_CH_W) {1'b0}};
    end else begin
      waker_channel_q <= {
        lost_wake_channel, divert_channel, kept_channel, msg_done_channel, rec_channel, wr_channel
      };
    end
  end

  always @* begin : b_wake
    integer w;
    integer c;

    for (c = 0; c < CHANNELS; c = c + 1) begin
      wake[c] = clear_valid_q && clear_channel_q == c[HFH_CH_W-1:0];
      for (w = 0; w < WAKERS; w = w + 1) begin
        wake[c] = wake[c] ||
            (waker_q[w] && waker_channel_q[w*HFH_CH_W+:HFH_CH_W] == c[HFH_CH_W-1:0]);
      end
    end
  end

  always @* begin : b_promote_read
    integer c;

    for (c = 0; c < CHANNELS; c = c + 1) begin
      chan_promote[c] = phase_w[c*HFH_PH_W+HFH_PH_PROMOTE];
    end
  end

  // SESSION READ
  // While a switch drains, E still counts the old session, so the read returns the
  // previous slot until the start grant makes the phase normal.
  reg [HFH_SESS_W-1:0] sess_value;
  reg [SLOT_W-1:0] sess_slot;

  always @* begin : b_session
    if (phase_w[sess_rd_channel*HFH_PH_W+:HFH_STEP_W] == HFH_STEP_DRAIN) begin
      sess_slot = prev_w[sess_rd_channel*SLOT_W+:SLOT_W];
    end else begin
      sess_slot = cur_w[sess_rd_channel*SLOT_W+:SLOT_W];
    end
    case (sess_slot)
      2'd0: sess_value = slot0_w[sess_rd_channel*HFH_SESS_W+:HFH_SESS_W];
      2'd1: sess_value = slot1_w[sess_rd_channel*HFH_SESS_W+:HFH_SESS_W];
      default: sess_value = slot2_w[sess_rd_channel*HFH_SESS_W+:HFH_SESS_W];
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sess_rd_session <= {HFH_SESS_W{1'b0}};
    end else begin
      sess_rd_session <= sess_value;
    end
  end

  assign chan_rst_busy = reset_active_q;
  assign chan_clear_valid = clear_valid_q;
  assign chan_clear_channel = clear_channel_q;
  assign chan_count = count_q;
  assign stat_expect = stat_expect_q;
  assign stat_state = stat_state_q;

endmodule
