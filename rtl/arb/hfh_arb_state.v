// Per-channel sequence state, pending-winner records per line and the channel reset.

module hfh_arb_state (
    clk,
    rst_n,
    clear,
    read0_channel,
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
  localparam PKT_W = 8;  // packets of one channel in the lanes
  localparam [PKT_W-1:0] PKT_SAT = 8'd7;
  localparam [PKT_W-1:0] PKT_FULL = 8'd255;

  input wire clk;
  input wire rst_n;
  input wire clear;

  // READ PORTS
  input wire [HFH_LINES*HFH_CH_W-1:0] read0_channel;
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
  output reg [HFH_LINES*3-1:0] read1_slot_eq;

  // PENDING-WINNER RECORDS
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

  reg [CHANNELS-1:0] valid_d;
  reg [CHANNELS*HFH_SEQ_W-1:0] expect_d;
  reg [CHANNELS*HFH_SESS_W-1:0] slot0_d;
  reg [CHANNELS*HFH_SESS_W-1:0] slot1_d;
  reg [CHANNELS*HFH_SESS_W-1:0] slot2_d;
  reg [CHANNELS*SLOT_W-1:0] cur_d;
  reg [CHANNELS*SLOT_W-1:0] prev_d;
  reg [CHANNELS-1:0] prev_ok_d;
  reg [CHANNELS*PH_W-1:0] phase_d;
  reg [CHANNELS*SLOT_W-1:0] wait_d;
  reg [CHANNELS-1:0] gap_d;
  reg [CHANNELS*PKT_W-1:0] count_d;
  reg [CHANNELS*HFH_LANE_W-1:0] lane_d;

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

  reg [2:0] count_up;
  reg [2:0] count_down;
  reg stat_pending;
  reg [PKT_W-1:0] stat_count;
  reg [HFH_SEQ_W-1:0] stat_value;
  reg stat_valid;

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
      read0_expect[i*HFH_SEQ_W+:HFH_SEQ_W] = expect_q[rd0*HFH_SEQ_W+:HFH_SEQ_W];
      read1_valid[i] = valid_q[rd1];
      read1_gap[i] = gap_q[rd1];
      read1_cur[i*SLOT_W+:SLOT_W] = cur_q[rd1*SLOT_W+:SLOT_W];
      read1_prev[i*SLOT_W+:SLOT_W] = prev_q[rd1*SLOT_W+:SLOT_W];
      read1_prev_ok[i] = prev_ok_q[rd1];
      read1_phase[i*PH_W+:PH_W] = phase_q[rd1*PH_W+:PH_W];
      read1_wait[i*SLOT_W+:SLOT_W] = wait_q[rd1*SLOT_W+:SLOT_W];
      read1_busy[i] = |count_q[rd1*PKT_W+:PKT_W];
      read1_lane[i*HFH_LANE_W+:HFH_LANE_W] = lane_q[rd1*HFH_LANE_W+:HFH_LANE_W];
      read1_slot_eq[i*3+0] = slot0_q[rd1*HFH_SESS_W+:HFH_SESS_W] ==
          read1_session[i*HFH_SESS_W+:HFH_SESS_W];
      read1_slot_eq[i*3+1] = slot1_q[rd1*HFH_SESS_W+:HFH_SESS_W] ==
          read1_session[i*HFH_SESS_W+:HFH_SESS_W];
      read1_slot_eq[i*3+2] = slot2_q[rd1*HFH_SESS_W+:HFH_SESS_W] ==
          read1_session[i*HFH_SESS_W+:HFH_SESS_W];
      read1_resetting[i] = reset_active_q && (rd1 == reset_channel_q);
      read1_full[i] = count_q[rd1*PKT_W+:PKT_W] == PKT_FULL;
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

    reset_pending = count_q[reset_channel_q*PKT_W+:PKT_W] != {PKT_W{1'b0}};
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

  // WRITE ENABLES
  // One decoder per writer gives a one-hot enable over the channels, computed once.
  reg [HFH_LINES*CHANNELS-1:0] fc_we;  // bad frame check of line l restores channel c
  reg [HFH_LINES*CHANNELS-1:0] hdr_we;  // header i writes channel c
  reg [HFH_LINES*CHANNELS-1:0] up_we;  // header i put a packet of channel c in the lanes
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
        hdr_we[l*CHANNELS+c] = wr_channel[l*HFH_CH_W+:HFH_CH_W] == c[HFH_CH_W-1:0];
        up_we[l*CHANNELS+c] = wr_direct[l] && hdr_we[l*CHANNELS+c];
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

  // NEXT STATE
  // Frame checks are applied before the headers, and headers in line order, so for one
  // channel the last writer of a field wins.
  always @* begin : b_next
    integer i;
    integer l;
    integer c;

    valid_d = valid_q;
    expect_d = expect_q;
    slot0_d = slot0_q;
    slot1_d = slot1_q;
    slot2_d = slot2_q;
    cur_d = cur_q;
    prev_d = prev_q;
    prev_ok_d = prev_ok_q;
    phase_d = phase_q;
    wait_d = wait_q;
    gap_d = gap_q;
    count_d = count_q;
    lane_d = lane_q;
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
    reset_active_d = reset_active_q;
    reset_channel_d = reset_channel_q;
    count_up = 3'd0;
    count_down = 3'd0;

    // PENDING-WINNER RECORDS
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
      end

      // A diverted winner ends where its lane stopped.
      if (divert_record[l]) begin
        rec_end_d[l*HFH_SEQ_W+:HFH_SEQ_W] = divert_value;
      end
    end

    for (c = 0; c < CHANNELS; c = c + 1) begin
      // DIVERSIONS
      // A diversion is applied only in a cycle without a frame check or header write of its
      // channel, so it never meets another writer of E.
      if (divert_we[c]) begin
        expect_d[c*HFH_SEQ_W+:HFH_SEQ_W] = divert_value;
      end

      // FRAME CHECKS
      for (l = 0; l < HFH_LINES; l = l + 1) begin
        if (fc_we[l*CHANNELS+c]) begin
          gap_d[c] = rec_gap[l];
          if (rec_first[l]) begin
            valid_d[c] = 1'b0;
          end else begin
            expect_d[c*HFH_SEQ_W+:HFH_SEQ_W] = rec_restore[l*HFH_SEQ_W+:HFH_SEQ_W];
          end
        end
      end

      // NEW-SESSION CHECKS
      // Drops are applied before switches, so a good check wins over a failed one.
      for (l = 0; l < HFH_LINES; l = l + 1) begin
        if (new_we[l*CHANNELS+c] && new_drop[l] && phase_q[c*PH_W+:PH_W] == PH_WAIT) begin
          phase_d[c*PH_W+:PH_W] = PH_NORMAL;
        end
      end
      for (l = 0; l < HFH_LINES; l = l + 1) begin
        if (new_we[l*CHANNELS+c] && new_commit[l] && phase_q[c*PH_W+:PH_W] == PH_WAIT) begin
          prev_d[c*SLOT_W+:SLOT_W] = cur_q[c*SLOT_W+:SLOT_W];
          cur_d[c*SLOT_W+:SLOT_W] = wait_q[c*SLOT_W+:SLOT_W];
          prev_ok_d[c] = 1'b1;
          phase_d[c*PH_W+:PH_W] = PH_DRAIN;
        end
      end

      // HEADERS
      for (i = 0; i < HFH_LINES; i = i + 1) begin
        if (hdr_we[i*CHANNELS+c] && wr_commit[i]) begin
          expect_d[c*HFH_SEQ_W+:HFH_SEQ_W] = wr_end[i*HFH_SEQ_W+:HFH_SEQ_W];
          gap_d[c] = wr_advance[i];
          if (wr_first[i]) begin
            valid_d[c] = 1'b1;
            slot0_d[c*HFH_SESS_W+:HFH_SESS_W] = wr_session[i*HFH_SESS_W+:HFH_SESS_W];
          end
        end
        if (hdr_we[i*CHANNELS+c] && wr_sess_set[i]) begin
          cur_d[c*SLOT_W+:SLOT_W] = wr_sess_cur[i*SLOT_W+:SLOT_W];
          prev_d[c*SLOT_W+:SLOT_W] = wr_sess_prev[i*SLOT_W+:SLOT_W];
          prev_ok_d[c] = wr_sess_prev_ok[i];
          phase_d[c*PH_W+:PH_W] = wr_sess_phase[i*PH_W+:PH_W];
          wait_d[c*SLOT_W+:SLOT_W] = wr_sess_wait[i*SLOT_W+:SLOT_W];
        end
        if (hdr_we[i*CHANNELS+c] && wr_wait_start[i]) begin
          case (wr_sess_wait[i*SLOT_W+:SLOT_W])
            2'd0: slot0_d[c*HFH_SESS_W+:HFH_SESS_W] = wr_session[i*HFH_SESS_W+:HFH_SESS_W];
            2'd1: slot1_d[c*HFH_SESS_W+:HFH_SESS_W] = wr_session[i*HFH_SESS_W+:HFH_SESS_W];
            default: slot2_d[c*HFH_SESS_W+:HFH_SESS_W] = wr_session[i*HFH_SESS_W+:HFH_SESS_W];
          endcase
        end
        if (up_we[i*CHANNELS+c]) begin
          if (wr_cand && i == 0) begin
            lane_d[c*HFH_LANE_W+:HFH_LANE_W] = HFH_LANE_HOLD;
          end else if (wr_fix && i == 0) begin
            lane_d[c*HFH_LANE_W+:HFH_LANE_W] = HFH_LANE_FIX;
          end else begin
            lane_d[c*HFH_LANE_W+:HFH_LANE_W] = i[HFH_LANE_W-1:0];
          end
        end
      end

      // PACKETS IN THE LANES
      count_up   = 3'd0;
      count_down = 3'd0;
      for (i = 0; i < HFH_LINES; i = i + 1) begin
        count_up = count_up + {2'd0, up_we[i*CHANNELS+c]};
      end
      for (i = 0; i < HFH_LANES; i = i + 1) begin
        count_down = count_down + {2'd0, down_we[i*CHANNELS+c]};
      end
      count_d[c*PKT_W+:PKT_W] = count_q[c*PKT_W+:PKT_W] + {{(PKT_W - 3) {1'b0}}, count_up} -
          {{(PKT_W - 3) {1'b0}}, count_down};

      // CHANNEL RESET
      // The resetting channel's headers are discarded, so nothing above writes it when it
      // clears.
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
    stat_count = count_q[stat_channel*PKT_W+:PKT_W];
    stat_value = expect_q[stat_channel*HFH_SEQ_W+:HFH_SEQ_W];
    stat_valid = valid_q[stat_channel];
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
      rec_valid <= {HFH_LINES{1'b0}};
      reset_active_q <= 1'b0;
      clear_valid_q <= 1'b0;
      stat_expect_q <= {HFH_SEQ_W{1'b0}};
      stat_state_q <= 8'd0;
    end else begin
      valid_q <= valid_d;
      expect_q <= expect_d;
      slot0_q <= slot0_d;
      slot1_q <= slot1_d;
      slot2_q <= slot2_d;
      cur_q <= cur_d;
      prev_q <= prev_d;
      prev_ok_q <= prev_ok_d;
      phase_q <= phase_d;
      wait_q <= wait_d;
      gap_q <= gap_d;
      count_q <= count_d;
      lane_q <= lane_d;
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

  // E READ AND WAKE-UPS
  // The writers of a cycle are registered with their channels and decoded in the next
  // cycle, so the wake-up is not behind the stage 1 next-state logic.
  localparam WAKERS = 2 * HFH_LINES + HFH_LANES + 1;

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
      waker_q[WAKERS-1] <= divert_apply;
      exp_value <= expect_q[exp_channel*HFH_SEQ_W+:HFH_SEQ_W];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waker_channel_q <= {(WAKERS * HFH_CH_W) {1'b0}};
    end else begin
      waker_channel_q <= {divert_channel, msg_done_channel, rec_channel, wr_channel};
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
  reg [HFH_SESS_W-1:0] sess_value;

  always @* begin : b_session
    case (cur_q[sess_rd_channel*SLOT_W+:SLOT_W])
      2'd0: sess_value = slot0_q[sess_rd_channel*HFH_SESS_W+:HFH_SESS_W];
      2'd1: sess_value = slot1_q[sess_rd_channel*HFH_SESS_W+:HFH_SESS_W];
      default: sess_value = slot2_q[sess_rd_channel*HFH_SESS_W+:HFH_SESS_W];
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
