// Per-channel sequence state, the channel reset and the state read ports of the arbiter.

module hfh_arb_state (
    clk,
    rst_n,
    clear,
    read0_channel,
    read0_session,
    read0_expect,
    read0_restore,
    read1_channel,
    read1_session,
    read1_valid,
    read1_gap,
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
  /* verilator lint_on UNUSEDPARAM */

  // Channels kept in state; smaller only for formal runs
  parameter integer CHANNELS = HFH_CHANNELS;

  localparam SLOT_W = 2;
  localparam PH_W = 2;
  localparam [PH_W-1:0] PH_NORMAL = 2'd0;
  localparam [PH_W-1:0] PH_WAIT = 2'd1;
  localparam [PH_W-1:0] PH_DRAIN = 2'd2;
  localparam [PH_W-1:0] PH_PROMOTE = 2'd3;  // a held packet becomes the first packet
  localparam PKT_W = 8;  // packets of one channel in the lanes
  localparam [PKT_W-1:0] PKT_SAT = 8'd7;
  localparam [PKT_W-1:0] PKT_FULL = 8'd255;

  input wire clk;
  input wire rst_n;
  input wire clear;

  // READ PORTS
  input wire [HFH_LINES*HFH_CH_W-1:0] read0_channel;
  input wire [HFH_LINES*HFH_SESS_W-1:0] read0_session;
  output reg [HFH_LINES*HFH_SEQ_W-1:0] read0_expect;
  output reg [HFH_LINES*HFH_SEQ_W-1:0] read0_restore;
  input wire [HFH_LINES*HFH_CH_W-1:0] read1_channel;
  input wire [HFH_LINES*HFH_SESS_W-1:0] read1_session;
  output reg [HFH_LINES-1:0] read1_valid;
  output reg [HFH_LINES-1:0] read1_gap;
  output reg [HFH_LINES*SLOT_W-1:0] read1_cur;
  output reg [HFH_LINES*SLOT_W-1:0] read1_prev;
  output reg [HFH_LINES-1:0] read1_prev_ok;
  output reg [HFH_LINES*PH_W-1:0] read1_phase;
  output reg [HFH_LINES*SLOT_W-1:0] read1_wait;
  output reg [HFH_LINES-1:0] read1_busy;
  output reg [HFH_LINES*HFH_LANE_W-1:0] read1_lane;
  output reg [HFH_LINES-1:0] read1_resetting;
  output reg [HFH_LINES-1:0] read1_full;  // packets in the lanes at the count's limit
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
  input wire [HFH_LINES*PH_W-1:0] wr_sess_phase;
  input wire [HFH_LINES*SLOT_W-1:0] wr_sess_wait;
  input wire [HFH_LINES*HFH_SEQ_W-1:0] wr_end;
  input wire [HFH_LINES*HFH_SESS_W-1:0] wr_session;
  input wire [HFH_LINES*HFH_TAG_W-1:0] wr_tag;
  input wire [HFH_LINES*HFH_TS_W-1:0] wr_time;
  input wire [HFH_LINES*HFH_SEQ_W-1:0] wr_cancel_first;
  input wire [HFH_LINES*HFH_SEQ_W-1:0] wr_restore;
  input wire [HFH_LINES-1:0] wr_gap;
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
  reg [CHANNELS-1:0] valid_q;
  reg [CHANNELS*HFH_SEQ_W-1:0] expect_q;
  reg [CHANNELS*HFH_SESS_W-1:0] slot0_q;
  reg [CHANNELS*HFH_SESS_W-1:0] slot1_q;
  reg [CHANNELS*HFH_SESS_W-1:0] slot2_q;
  reg [CHANNELS*SLOT_W-1:0] cur_q;
  reg [CHANNELS*SLOT_W-1:0] prev_q;
  reg [CHANNELS-1:0] prev_ok_q;
  reg [CHANNELS*PH_W-1:0] phase_q;
  reg [CHANNELS*SLOT_W-1:0] wait_q;
  reg [CHANNELS-1:0] gap_q;
  reg [CHANNELS*PKT_W-1:0] count_q;
  reg [CHANNELS*HFH_LANE_W-1:0] lane_q;

  // State with the header writes of the cycle before applied
  wire [CHANNELS-1:0] valid_w;
  wire [CHANNELS*HFH_SEQ_W-1:0] expect_w;
  wire [CHANNELS*HFH_SESS_W-1:0] slot0_w;
  wire [CHANNELS*HFH_SESS_W-1:0] slot1_w;
  wire [CHANNELS*HFH_SESS_W-1:0] slot2_w;
  wire [CHANNELS*SLOT_W-1:0] cur_w;
  wire [CHANNELS*SLOT_W-1:0] prev_w;
  wire [CHANNELS-1:0] prev_ok_w;
  wire [CHANNELS*PH_W-1:0] phase_w;
  wire [CHANNELS*SLOT_W-1:0] wait_w;
  wire [CHANNELS-1:0] gap_w;
  wire [CHANNELS*PKT_W-1:0] count_w;
  wire [CHANNELS*HFH_LANE_W-1:0] lane_w;

  reg [CHANNELS-1:0] valid_d;
  reg [CHANNELS*HFH_SEQ_W-1:0] expect_d;
  reg [CHANNELS*SLOT_W-1:0] cur_d;
  reg [CHANNELS*SLOT_W-1:0] prev_d;
  reg [CHANNELS-1:0] prev_ok_d;
  reg [CHANNELS*PH_W-1:0] phase_d;
  reg [CHANNELS-1:0] gap_d;
  reg [CHANNELS*PKT_W-1:0] count_d;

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

  reg [2:0] count_down;
  reg stat_pending;
  reg [PKT_W-1:0] stat_count;
  reg [HFH_SEQ_W-1:0] stat_value;
  reg stat_valid;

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
      .count_w        (count_w),
      .lane_w         (lane_w),
      .read0_channel  (read0_channel),
      .read0_session  (read0_session),
      .read1_channel  (read1_channel),
      .read1_session  (read1_session),
      .read1_slot_eq  (read1_slot_eq)
  );

  // WRITE ENABLES
  // One decoder per writer gives a one-hot enable over the channels, computed once.
  reg [HFH_LINES*CHANNELS-1:0] fc_we;  // bad frame check of line l restores channel c
  reg [HFH_LANES*CHANNELS-1:0] down_we;  // lane m finished a packet of channel c
  reg [CHANNELS-1:0] divert_we;
  reg [HFH_LINES*CHANNELS-1:0] new_we;  // line l's new-session check concerns channel c
  reg [CHANNELS-1:0] clear_we;

  always @* begin : b_enables
    integer l;
    integer m;
    integer c;

    for (c = 0; c < CHANNELS; c = c + 1) begin
      for (l = 0; l < HFH_LINES; l = l + 1) begin
        fc_we[l*CHANNELS+c] = fc_hit[l] && fc_bad[l] &&
            rec_channel[l*HFH_CH_W+:HFH_CH_W] == c[HFH_CH_W-1:0];
        new_we[l*CHANNELS+c] = kept_channel[l*HFH_CH_W+:HFH_CH_W] == c[HFH_CH_W-1:0];
      end
      for (m = 0; m < HFH_LANES; m = m + 1) begin
        down_we[m*CHANNELS+c] = msg_done_valid[m] &&
            msg_done_channel[m*HFH_CH_W+:HFH_CH_W] == c[HFH_CH_W-1:0];
      end
      divert_we[c] = divert_apply && divert_channel == c[HFH_CH_W-1:0];
      clear_we[c]  = reset_done && reset_channel_q == c[HFH_CH_W-1:0];
    end
  end

  // READ PORTS
  // Each port selects its channel's fields with an indexed part-select and compares after
  // the select.
  reg [HFH_CH_W-1:0] rd0;
  reg [HFH_CH_W-1:0] rd1;

  always @* begin : b_read
    integer i;
    integer l;

    read0_expect  = {(HFH_LINES * HFH_SEQ_W) {1'b0}};
    read0_restore = {(HFH_LINES * HFH_SEQ_W) {1'b0}};
    for (i = 0; i < HFH_LINES; i = i + 1) begin
      rd0 = read0_channel[i*HFH_CH_W+:HFH_CH_W];
      rd1 = read1_channel[i*HFH_CH_W+:HFH_CH_W];
      read0_expect[i*HFH_SEQ_W+:HFH_SEQ_W] = expect_w[rd0*HFH_SEQ_W+:HFH_SEQ_W];
      read1_valid[i] = valid_w[rd1];
      read1_gap[i] = gap_w[rd1];
      read1_cur[i*SLOT_W+:SLOT_W] = cur_w[rd1*SLOT_W+:SLOT_W];
      read1_prev[i*SLOT_W+:SLOT_W] = prev_w[rd1*SLOT_W+:SLOT_W];
      read1_prev_ok[i] = prev_ok_w[rd1];
      read1_phase[i*PH_W+:PH_W] = phase_w[rd1*PH_W+:PH_W];
      read1_wait[i*SLOT_W+:SLOT_W] = wait_w[rd1*SLOT_W+:SLOT_W];
      read1_busy[i] = |count_w[rd1*PKT_W+:PKT_W];
      read1_lane[i*HFH_LANE_W+:HFH_LANE_W] = lane_w[rd1*HFH_LANE_W+:HFH_LANE_W];
      read1_resetting[i] = reset_active_q && (rd1 == reset_channel_q);
      read1_full[i] = count_w[rd1*PKT_W+:PKT_W] == PKT_FULL;
      for (l = 0; l < HFH_LINES; l = l + 1) begin
        if (rec_valid[l] && rec_channel[l*HFH_CH_W+:HFH_CH_W] == rd0) begin
          read0_restore[i*HFH_SEQ_W+:HFH_SEQ_W] = rec_restore[l*HFH_SEQ_W+:HFH_SEQ_W];
        end
      end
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

  // NEXT STATE
  // Diversions, frame checks and new-session checks of this cycle come after the header
  // writes of the cycle before, as they would if those were written at once.
  reg [PH_W-1:0] phase_now;

  always @* begin : b_next
    integer i;
    integer l;
    integer c;

    valid_d = valid_w;
    expect_d = expect_w;
    cur_d = cur_w;
    prev_d = prev_w;
    prev_ok_d = prev_ok_w;
    phase_d = phase_w;
    gap_d = gap_w;
    count_d = count_w;
    reset_active_d = reset_active_q;
    reset_channel_d = reset_channel_q;
    count_down = 3'd0;
    phase_now = PH_NORMAL;

    for (c = 0; c < CHANNELS; c = c + 1) begin
      // DIVERSIONS
      // A diversion is applied only in a cycle without a frame check or header of its
      // channel in stage 1, so it never meets another writer of E.
      // The lane stopped at divert_value, so nothing before it is skipped unless the lane
      // delivered none of the packet and its decision carried the gap flag.
      if (divert_we[c]) begin
        expect_d[c*HFH_SEQ_W+:HFH_SEQ_W] = divert_value;
        gap_d[c] = divert_gap;
        // The lane delivered nothing of a first packet, so its rest is granted as one.
        if (divert_first && phase_w[c*PH_W+:PH_W] == PH_NORMAL) begin
          phase_d[c*PH_W+:PH_W] = PH_PROMOTE;
        end
      end

      // FRAME CHECKS
      for (l = 0; l < HFH_LINES; l = l + 1) begin
        if (fc_we[l*CHANNELS+c]) begin
          gap_d[c] = rec_gap[l];
          // A first packet with a shadow leaves E where it is, so every shadow is offered
          // at or behind E.
          if (rec_first[l] && rec_shadowed[l]) begin
            gap_d[c] = 1'b0;
            phase_d[c*PH_W+:PH_W] = PH_PROMOTE;
          end else if (rec_first[l]) begin
            valid_d[c] = 1'b0;
            phase_d[c*PH_W+:PH_W] = PH_NORMAL;
          end else begin
            expect_d[c*HFH_SEQ_W+:HFH_SEQ_W] = rec_restore[l*HFH_SEQ_W+:HFH_SEQ_W];
          end
        end
      end

      // NEW-SESSION CHECKS
      // Drops are applied before switches, so a good check wins over a failed one.
      phase_now = phase_w[c*PH_W+:PH_W];
      for (l = 0; l < HFH_LINES; l = l + 1) begin
        if (new_we[l*CHANNELS+c] && new_drop[l] && phase_now == PH_WAIT) begin
          phase_d[c*PH_W+:PH_W] = PH_NORMAL;
        end
        if (new_we[l*CHANNELS+c] && promote_drop[l] && phase_now == PH_PROMOTE) begin
          valid_d[c] = 1'b0;
          phase_d[c*PH_W+:PH_W] = PH_NORMAL;
        end
      end
      for (l = 0; l < HFH_LINES; l = l + 1) begin
        if (new_we[l*CHANNELS+c] && new_commit[l] && phase_now == PH_WAIT) begin
          prev_d[c*SLOT_W+:SLOT_W] = cur_w[c*SLOT_W+:SLOT_W];
          cur_d[c*SLOT_W+:SLOT_W] = wait_w[c*SLOT_W+:SLOT_W];
          prev_ok_d[c] = 1'b1;
          phase_d[c*PH_W+:PH_W] = PH_DRAIN;
        end
      end

      // PACKETS IN THE LANES
      count_down = 3'd0;
      for (i = 0; i < HFH_LANES; i = i + 1) begin
        count_down = count_down + {2'd0, down_we[i*CHANNELS+c]};
      end
      count_d[c*PKT_W+:PKT_W] = count_w[c*PKT_W+:PKT_W] - {{(PKT_W - 3) {1'b0}}, count_down};

      // CHANNEL RESET
      // The resetting channel's headers are discarded, so no header write meets the clear.
      if (clear_we[c]) begin
        valid_d[c] = 1'b0;
        expect_d[c*HFH_SEQ_W+:HFH_SEQ_W] = {HFH_SEQ_W{1'b0}};
        cur_d[c*SLOT_W+:SLOT_W] = 2'd0;
        prev_d[c*SLOT_W+:SLOT_W] = 2'd0;
        prev_ok_d[c] = 1'b0;
        phase_d[c*PH_W+:PH_W] = PH_NORMAL;
        gap_d[c] = 1'b0;
      end
    end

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
      valid_q <= {CHANNELS{1'b0}};
      expect_q <= {(CHANNELS * HFH_SEQ_W) {1'b0}};
      slot0_q <= {(CHANNELS * HFH_SESS_W) {1'b0}};
      slot1_q <= {(CHANNELS * HFH_SESS_W) {1'b0}};
      slot2_q <= {(CHANNELS * HFH_SESS_W) {1'b0}};
      cur_q <= {(CHANNELS * SLOT_W) {1'b0}};
      prev_q <= {(CHANNELS * SLOT_W) {1'b0}};
      prev_ok_q <= {CHANNELS{1'b0}};
      phase_q <= {(CHANNELS * PH_W) {1'b0}};
      wait_q <= {(CHANNELS * SLOT_W) {1'b0}};
      gap_q <= {CHANNELS{1'b0}};
      count_q <= {(CHANNELS * PKT_W) {1'b0}};
      lane_q <= {(CHANNELS * HFH_LANE_W) {1'b0}};
      reset_active_q <= 1'b0;
      reset_channel_q <= {HFH_CH_W{1'b0}};
      clear_valid_q <= 1'b0;
      clear_channel_q <= {HFH_CH_W{1'b0}};
      stat_expect_q <= {HFH_SEQ_W{1'b0}};
      stat_state_q <= 8'd0;
    end else if (clear) begin
      valid_q <= {CHANNELS{1'b0}};
      expect_q <= {(CHANNELS * HFH_SEQ_W) {1'b0}};
      cur_q <= {(CHANNELS * SLOT_W) {1'b0}};
      prev_q <= {(CHANNELS * SLOT_W) {1'b0}};
      prev_ok_q <= {CHANNELS{1'b0}};
      phase_q <= {(CHANNELS * PH_W) {1'b0}};
      wait_q <= {(CHANNELS * SLOT_W) {1'b0}};
      gap_q <= {CHANNELS{1'b0}};
      count_q <= {(CHANNELS * PKT_W) {1'b0}};
      lane_q <= {(CHANNELS * HFH_LANE_W) {1'b0}};
      reset_active_q <= 1'b0;
      clear_valid_q <= 1'b0;
      stat_expect_q <= {HFH_SEQ_W{1'b0}};
      stat_state_q <= 8'd0;
    end else begin
      valid_q <= valid_d;
      expect_q <= expect_d;
      slot0_q <= slot0_w;
      slot1_q <= slot1_w;
      slot2_q <= slot2_w;
      cur_q <= cur_d;
      prev_q <= prev_d;
      prev_ok_q <= prev_ok_d;
      phase_q <= phase_d;
      wait_q <= wait_w;
      gap_q <= gap_d;
      count_q <= count_d;
      lane_q <= lane_w;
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
      .rec_gap         (rec_gap)
  );

  // E READ AND WAKE-UPS
  // The writers of a cycle are registered with their channels and decoded in the next
  // cycle, so the wake-up is not behind the stage 1 next-state logic.
  localparam WAKERS = 3 * HFH_LINES + HFH_LANES + 1;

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
      waker_q[WAKERS-1] <= divert_apply;
      exp_value <= expect_w[exp_channel*HFH_SEQ_W+:HFH_SEQ_W];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waker_channel_q <= {(WAKERS * HFH_CH_W) {1'b0}};
    end else begin
      waker_channel_q <= {divert_channel, kept_channel, msg_done_channel, rec_channel, wr_channel};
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

  // SESSION READ
  // While a switch drains, E still counts the old session, so the read returns the
  // previous slot until the start grant makes the phase normal.
  reg [HFH_SESS_W-1:0] sess_value;
  reg [SLOT_W-1:0] sess_slot;

  always @* begin : b_session
    if (phase_w[sess_rd_channel*PH_W+:PH_W] == PH_DRAIN) begin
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
