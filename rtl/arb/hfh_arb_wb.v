// Header write stage of the arbiter state: the writes of the cycle before, applied to every channel.

module hfh_arb_wb (
    clk,
    rst_n,
    clear,
    wr_channel,
    wr_direct,
    wr_fix,
    wr_cand,
    wr_commit,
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
    valid_q,
    expect_q,
    slot0_q,
    slot1_q,
    slot2_q,
    cur_q,
    prev_q,
    prev_ok_q,
    phase_q,
    wait_q,
    gap_q,
    start_q,
    count_q,
    lane_q,
    valid_w,
    expect_w,
    slot0_w,
    slot1_w,
    slot2_w,
    cur_w,
    prev_w,
    prev_ok_w,
    phase_w,
    wait_w,
    gap_w,
    start_w,
    count_w,
    lane_w,
    read0_channel,
    read0_session,
    read1_session,
    read1_slot_eq,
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
    read1_full,
    lost0_channel,
    lost1_promote
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hfh_defs.vh"
  `include "hfh_arb_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Channels kept in state; smaller only for formal runs
  parameter integer CHANNELS = HFH_CHANNELS;

  localparam SLOT_W = 2;
  localparam PKT_W = 8;  // packets of one channel in the lanes
  localparam [PKT_W-1:0] PKT_FULL = 8'd255;

  input wire clk;
  input wire rst_n;
  input wire clear;

  // HEADER WRITES
  input wire [HFH_LINES*HFH_CH_W-1:0] wr_channel;
  input wire [HFH_LINES-1:0] wr_direct;
  input wire wr_fix;  // header 0 is a rebuilt packet on the fix lane
  input wire wr_cand;  // header 0 is a hold candidate on the hold lane
  input wire [HFH_LINES-1:0] wr_commit;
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

  // STORED STATE
  input wire [CHANNELS-1:0] valid_q;
  input wire [CHANNELS*HFH_SEQ_W-1:0] expect_q;
  input wire [CHANNELS*HFH_SESS_W-1:0] slot0_q;
  input wire [CHANNELS*HFH_SESS_W-1:0] slot1_q;
  input wire [CHANNELS*HFH_SESS_W-1:0] slot2_q;
  input wire [CHANNELS*SLOT_W-1:0] cur_q;
  input wire [CHANNELS*SLOT_W-1:0] prev_q;
  input wire [CHANNELS-1:0] prev_ok_q;
  input wire [CHANNELS*HFH_PH_W-1:0] phase_q;
  input wire [CHANNELS*SLOT_W-1:0] wait_q;
  input wire [CHANNELS-1:0] gap_q;
  input wire [CHANNELS-1:0] start_q;
  input wire [CHANNELS*PKT_W-1:0] count_q;
  input wire [CHANNELS*HFH_LANE_W-1:0] lane_q;

  // STATE WITH THE WRITES APPLIED
  output reg [CHANNELS-1:0] valid_w;
  output reg [CHANNELS*HFH_SEQ_W-1:0] expect_w;
  output reg [CHANNELS*HFH_SESS_W-1:0] slot0_w;
  output reg [CHANNELS*HFH_SESS_W-1:0] slot1_w;
  output reg [CHANNELS*HFH_SESS_W-1:0] slot2_w;
  output reg [CHANNELS*SLOT_W-1:0] cur_w;
  output reg [CHANNELS*SLOT_W-1:0] prev_w;
  output reg [CHANNELS-1:0] prev_ok_w;
  output reg [CHANNELS*HFH_PH_W-1:0] phase_w;
  output reg [CHANNELS*SLOT_W-1:0] wait_w;
  output reg [CHANNELS-1:0] gap_w;
  output reg [CHANNELS-1:0] start_w;
  output reg [CHANNELS*PKT_W-1:0] count_w;
  output reg [CHANNELS*HFH_LANE_W-1:0] lane_w;

  // SESSION COMPARES
  input wire [HFH_LINES*HFH_CH_W-1:0] read0_channel;
  input wire [HFH_LINES*HFH_SESS_W-1:0] read0_session;
  input wire [HFH_LINES*HFH_SESS_W-1:0] read1_session;
  output reg [HFH_LINES*3-1:0] read1_slot_eq;  // [i*3+j] session of header i is in slot j

  // STAGE 1 READS
  output reg [HFH_LINES-1:0] read1_valid;
  output reg [HFH_LINES-1:0] read1_gap;
  output reg [HFH_LINES-1:0] read1_start;
  output reg [HFH_LINES*SLOT_W-1:0] read1_cur;
  output reg [HFH_LINES*SLOT_W-1:0] read1_prev;
  output reg [HFH_LINES-1:0] read1_prev_ok;
  output reg [HFH_LINES*HFH_PH_W-1:0] read1_phase;
  output reg [HFH_LINES*SLOT_W-1:0] read1_wait;
  output reg [HFH_LINES-1:0] read1_busy;
  output reg [HFH_LINES*HFH_LANE_W-1:0] read1_lane;
  output reg [HFH_LINES-1:0] read1_full;  // packets in the lanes at the count's limit

  // LOST-REPORT READ
  input wire [HFH_CH_W-1:0] lost0_channel;  // channel of a lost report on entry
  output reg lost1_promote;  // its phase one cycle later is promotion, writes applied

  reg [HFH_LINES*3-1:0] slot_we;  // [k*3+j] registered header k writes slot j
  reg [HFH_LINES*CHANNELS-1:0] read1_hot_q;  // [i*CHANNELS+c] stage 1 header i is of channel c
  reg [HFH_LINES*HFH_LINES-1:0] read1_match_q;  // [i*4+k] stage 1 header i meets write k

  // WRITE REGISTERS
  reg [HFH_LINES*HFH_CH_W-1:0] wb_channel;
  reg [HFH_LINES-1:0] wb_commit;
  reg [HFH_LINES-1:0] wb_first;
  reg [HFH_LINES-1:0] wb_advance;
  reg [HFH_LINES-1:0] wb_direct;
  reg [HFH_LINES-1:0] wb_wait_start;
  reg [HFH_LINES-1:0] wb_sess_set;
  reg [HFH_LINES*SLOT_W-1:0] wb_sess_cur;
  reg [HFH_LINES*SLOT_W-1:0] wb_sess_prev;
  reg [HFH_LINES-1:0] wb_sess_prev_ok;
  reg [HFH_LINES*HFH_PH_W-1:0] wb_sess_phase;
  reg [HFH_LINES*SLOT_W-1:0] wb_sess_wait;
  reg [HFH_LINES*HFH_SEQ_W-1:0] wb_end;
  reg [HFH_LINES*HFH_SESS_W-1:0] wb_session;
  reg [HFH_LINES*HFH_LANE_W-1:0] wb_lane;
  reg [HFH_LINES*HFH_LANE_W-1:0] wr_lane;

  always @* begin : b_wr_lane
    integer i;

    for (i = 0; i < HFH_LINES; i = i + 1) begin
      wr_lane[i*HFH_LANE_W+:HFH_LANE_W] = i[HFH_LANE_W-1:0];
    end
    if (wr_cand) begin
      wr_lane[0+:HFH_LANE_W] = HFH_LANE_HOLD;
    end else if (wr_fix) begin
      wr_lane[0+:HFH_LANE_W] = HFH_LANE_FIX;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_commit <= {HFH_LINES{1'b0}};
      wb_first <= {HFH_LINES{1'b0}};
      wb_direct <= {HFH_LINES{1'b0}};
      wb_wait_start <= {HFH_LINES{1'b0}};
      wb_sess_set <= {HFH_LINES{1'b0}};
    end else if (clear) begin
      wb_commit <= {HFH_LINES{1'b0}};
      wb_first <= {HFH_LINES{1'b0}};
      wb_direct <= {HFH_LINES{1'b0}};
      wb_wait_start <= {HFH_LINES{1'b0}};
      wb_sess_set <= {HFH_LINES{1'b0}};
    end else begin
      wb_commit <= wr_commit;
      wb_first <= wr_first;
      wb_direct <= wr_direct;
      wb_wait_start <= wr_wait_start;
      wb_sess_set <= wr_sess_set;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_channel <= {(HFH_LINES * HFH_CH_W) {1'b0}};
      wb_advance <= {HFH_LINES{1'b0}};
      wb_sess_cur <= {(HFH_LINES * SLOT_W) {1'b0}};
      wb_sess_prev <= {(HFH_LINES * SLOT_W) {1'b0}};
      wb_sess_prev_ok <= {HFH_LINES{1'b0}};
      wb_sess_phase <= {(HFH_LINES * HFH_PH_W) {1'b0}};
      wb_sess_wait <= {(HFH_LINES * SLOT_W) {1'b0}};
      wb_end <= {(HFH_LINES * HFH_SEQ_W) {1'b0}};
      wb_session <= {(HFH_LINES * HFH_SESS_W) {1'b0}};
      wb_lane <= {(HFH_LINES * HFH_LANE_W) {1'b0}};
    end else begin
      wb_channel <= wr_channel;
      wb_advance <= wr_advance;
      wb_sess_cur <= wr_sess_cur;
      wb_sess_prev <= wr_sess_prev;
      wb_sess_prev_ok <= wr_sess_prev_ok;
      wb_sess_phase <= wr_sess_phase;
      wb_sess_wait <= wr_sess_wait;
      wb_end <= wr_end;
      wb_session <= wr_session;
      wb_lane <= wr_lane;
    end
  end

  always @* begin : b_slot_we
    integer k;

    for (k = 0; k < HFH_LINES; k = k + 1) begin
      slot_we[k*3+0] = (wb_commit[k] && wb_first[k]) ||
          (wb_wait_start[k] && wb_sess_wait[k*SLOT_W+:SLOT_W] == 2'd0);
      slot_we[k*3+1] = wb_wait_start[k] && wb_sess_wait[k*SLOT_W+:SLOT_W] == 2'd1;
      slot_we[k*3+2] = wb_wait_start[k] && wb_sess_wait[k*SLOT_W+:SLOT_W] != 2'd0 &&
          wb_sess_wait[k*SLOT_W+:SLOT_W] != 2'd1;
    end
  end

  // WRITE ENABLES
  // One-hot over the channels, decoded from registered channels.
  reg [HFH_LINES*CHANNELS-1:0] hdr_we;  // registered header i writes channel c
  reg [2:0] count_up;

  always @* begin : b_enables
    integer l;
    integer c;

    for (c = 0; c < CHANNELS; c = c + 1) begin
      for (l = 0; l < HFH_LINES; l = l + 1) begin
        hdr_we[l*CHANNELS+c] = wb_channel[l*HFH_CH_W+:HFH_CH_W] == c[HFH_CH_W-1:0];
      end
    end
  end

  // HEADER WRITES
  // Headers are applied in line order, so for one channel the last writer of a field wins.
  always @* begin : b_headers
    integer i;
    integer c;

    valid_w = valid_q;
    expect_w = expect_q;
    slot0_w = slot0_q;
    slot1_w = slot1_q;
    slot2_w = slot2_q;
    cur_w = cur_q;
    prev_w = prev_q;
    prev_ok_w = prev_ok_q;
    phase_w = phase_q;
    wait_w = wait_q;
    gap_w = gap_q;
    start_w = start_q;
    lane_w = lane_q;
    count_up = 3'd0;
    for (c = 0; c < CHANNELS; c = c + 1) begin
      for (i = 0; i < HFH_LINES; i = i + 1) begin
        if (hdr_we[i*CHANNELS+c] && wb_commit[i]) begin
          expect_w[c*HFH_SEQ_W+:HFH_SEQ_W] = wb_end[i*HFH_SEQ_W+:HFH_SEQ_W];
          gap_w[c] = wb_advance[i];
          if (wb_first[i]) begin
            valid_w[c] = 1'b1;
          end
          if (wb_first[i] || wb_direct[i]) begin
            start_w[c] = 1'b0;
          end
        end
        if (hdr_we[i*CHANNELS+c] && wb_sess_set[i]) begin
          cur_w[c*SLOT_W+:SLOT_W] = wb_sess_cur[i*SLOT_W+:SLOT_W];
          prev_w[c*SLOT_W+:SLOT_W] = wb_sess_prev[i*SLOT_W+:SLOT_W];
          prev_ok_w[c] = wb_sess_prev_ok[i];
          phase_w[c*HFH_PH_W+:HFH_PH_W] = wb_sess_phase[i*HFH_PH_W+:HFH_PH_W];
          wait_w[c*SLOT_W+:SLOT_W] = wb_sess_wait[i*SLOT_W+:SLOT_W];
        end
        // A first packet writes slot 0 and a new session its waiting slot, both from the
        // header's session, so one enable per slot covers both.
        if (hdr_we[i*CHANNELS+c] && slot_we[i*3+0]) begin
          slot0_w[c*HFH_SESS_W+:HFH_SESS_W] = wb_session[i*HFH_SESS_W+:HFH_SESS_W];
        end
        if (hdr_we[i*CHANNELS+c] && slot_we[i*3+1]) begin
          slot1_w[c*HFH_SESS_W+:HFH_SESS_W] = wb_session[i*HFH_SESS_W+:HFH_SESS_W];
        end
        if (hdr_we[i*CHANNELS+c] && slot_we[i*3+2]) begin
          slot2_w[c*HFH_SESS_W+:HFH_SESS_W] = wb_session[i*HFH_SESS_W+:HFH_SESS_W];
        end
        if (hdr_we[i*CHANNELS+c] && wb_direct[i]) begin
          lane_w[c*HFH_LANE_W+:HFH_LANE_W] = wb_lane[i*HFH_LANE_W+:HFH_LANE_W];
        end
      end

      count_up = 3'd0;
      for (i = 0; i < HFH_LINES; i = i + 1) begin
        count_up = count_up + {2'd0, hdr_we[i*CHANNELS+c] && wb_direct[i]};
      end
      count_w[c*PKT_W+:PKT_W] = count_q[c*PKT_W+:PKT_W] + {{(PKT_W - 3) {1'b0}}, count_up};
    end
  end
  // SESSION COMPARES
  // The session of each header is compared with its channel's slots in stage 0, and with
  // the sessions of the headers then in stage 1, whose slot writes the stage 0 read misses.
  // Stage 1 picks the compare of the last writer of each slot, so the 80-bit slot read and
  // compare stay out of the stage 1 decisions.
  reg [HFH_LINES*3-1:0] slot_eq_d;
  reg [HFH_LINES*HFH_LINES-1:0] cross_eq_d;  // [i*4+k] header i and stage 1 header k
  reg [HFH_LINES*3-1:0] slot_eq_q;
  reg [HFH_LINES*HFH_LINES-1:0] cross_eq_q;
  reg [HFH_CH_W-1:0] rd_slot;

  always @* begin : b_slot_compare
    integer i;
    integer k;

    for (i = 0; i < HFH_LINES; i = i + 1) begin
      rd_slot = read0_channel[i*HFH_CH_W+:HFH_CH_W];
      slot_eq_d[i*3+0] = slot0_w[rd_slot*HFH_SESS_W+:HFH_SESS_W] ==
          read0_session[i*HFH_SESS_W+:HFH_SESS_W];
      slot_eq_d[i*3+1] = slot1_w[rd_slot*HFH_SESS_W+:HFH_SESS_W] ==
          read0_session[i*HFH_SESS_W+:HFH_SESS_W];
      slot_eq_d[i*3+2] = slot2_w[rd_slot*HFH_SESS_W+:HFH_SESS_W] ==
          read0_session[i*HFH_SESS_W+:HFH_SESS_W];
      for (k = 0; k < HFH_LINES; k = k + 1) begin
        cross_eq_d[i*HFH_LINES+k] = read0_session[i*HFH_SESS_W+:HFH_SESS_W] ==
            read1_session[k*HFH_SESS_W+:HFH_SESS_W];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_eq_q  <= {(HFH_LINES * 3) {1'b0}};
      cross_eq_q <= {(HFH_LINES * HFH_LINES) {1'b0}};
    end else begin
      slot_eq_q  <= slot_eq_d;
      cross_eq_q <= cross_eq_d;
    end
  end

  always @* begin : b_slot_pick
    integer i;
    integer j;
    integer k;

    for (i = 0; i < HFH_LINES; i = i + 1) begin
      for (j = 0; j < 3; j = j + 1) begin
        read1_slot_eq[i*3+j] = slot_eq_q[i*3+j];
        for (k = 0; k < HFH_LINES; k = k + 1) begin
          if (slot_we[k*3+j] && read1_match_q[i*HFH_LINES+k]) begin
            read1_slot_eq[i*3+j] = cross_eq_q[i*HFH_LINES+k];
          end
        end
      end
    end
  end

  // STAGE 1 READS
  // Stage 1 reads the stored state through a one-hot channel select registered in stage 0,
  // and applies the writes of these registers through channel matches also registered in
  // stage 0. The read equals the state with the writes applied, but no channel decode and
  // no 64-entry write lie in front of the stage 1 decisions.

  always @(posedge clk or negedge rst_n) begin : b_read1_select
    integer i;
    integer k;
    integer c;

    if (!rst_n) begin
      read1_hot_q   <= {HFH_LINES{{{(CHANNELS - 1) {1'b0}}, 1'b1}}};
      read1_match_q <= {(HFH_LINES * HFH_LINES) {1'b1}};
    end else begin
      for (i = 0; i < HFH_LINES; i = i + 1) begin
        for (c = 0; c < CHANNELS; c = c + 1) begin
          read1_hot_q[i*CHANNELS+c] <= read0_channel[i*HFH_CH_W+:HFH_CH_W] == c[HFH_CH_W-1:0];
        end
        for (k = 0; k < HFH_LINES; k = k + 1) begin
          read1_match_q[i*HFH_LINES+k] <= read0_channel[i*HFH_CH_W+:HFH_CH_W] ==
              wr_channel[k*HFH_CH_W+:HFH_CH_W];
        end
      end
    end
  end

  // Every field of a channel's entry is read as the OR reduction of its bit column under
  // the select. The module is mapped without ABC's restructuring, so an OR chain over the
  // channels would stay as deep as it is written. The packet count is read as compares
  // made per channel before the select, one for each number of direct writes that can be
  // added to it.
  localparam ENTRY_W = 4 + 3 * SLOT_W + HFH_PH_W + HFH_LANE_W + 6;
  localparam E_VALID = 0;
  localparam E_GAP = 1;
  localparam E_START = 2;
  localparam E_PREV_OK = 3;
  localparam E_CUR = 4;
  localparam E_PREV = E_CUR + SLOT_W;
  localparam E_WAIT = E_PREV + SLOT_W;
  localparam E_PHASE = E_WAIT + SLOT_W;
  localparam E_LANE = E_PHASE + HFH_PH_W;
  localparam E_BUSY = E_LANE + HFH_LANE_W;  // count not 0
  localparam E_LEFT = E_BUSY + 1;  // [u] count is PKT_FULL - u, u = 0 to 4

  reg [CHANNELS*ENTRY_W-1:0] entry;
  reg [ENTRY_W*CHANNELS-1:0] column;  // [b*CHANNELS+c] bit b of channel c's entry
  reg [HFH_LINES*ENTRY_W-1:0] read1_entry;

  always @* begin : b_entry
    integer c;
    integer b;
    integer u;
    reg [PKT_W-1:0] count;
    reg [4:0] left;

    for (c = 0; c < CHANNELS; c = c + 1) begin
      count = count_q[c*PKT_W+:PKT_W];
      for (u = 0; u < 5; u = u + 1) begin
        left[u] = count == PKT_FULL - u[PKT_W-1:0];
      end
      entry[c*ENTRY_W+:ENTRY_W] = {
        left,
        count != {PKT_W{1'b0}},
        lane_q[c*HFH_LANE_W+:HFH_LANE_W],
        phase_q[c*HFH_PH_W+:HFH_PH_W],
        wait_q[c*SLOT_W+:SLOT_W],
        prev_q[c*SLOT_W+:SLOT_W],
        cur_q[c*SLOT_W+:SLOT_W],
        prev_ok_q[c],
        start_q[c],
        gap_q[c],
        valid_q[c]
      };
    end
    for (b = 0; b < ENTRY_W; b = b + 1) begin
      for (c = 0; c < CHANNELS; c = c + 1) begin
        column[b*CHANNELS+c] = entry[c*ENTRY_W+b];
      end
    end
  end

  always @* begin : b_read1_entry
    integer i;
    integer b;

    for (i = 0; i < HFH_LINES; i = i + 1) begin
      for (b = 0; b < ENTRY_W; b = b + 1) begin
        read1_entry[i*ENTRY_W+b] = |(read1_hot_q[i*CHANNELS+:CHANNELS] &
            column[b*CHANNELS+:CHANNELS]);
      end
    end
  end

  reg [2:0] read1_up;
  reg [4:0] read1_up_hot;  // [u] u direct writes of the cycle before
  reg [4:0] read1_left;
  reg read1_hit;

  always @* begin : b_read1
    integer i;
    integer k;
    integer u;

    read1_up = 3'd0;
    read1_up_hot = 5'd0;
    read1_left = 5'd0;
    read1_hit = 1'b0;
    for (i = 0; i < HFH_LINES; i = i + 1) begin
      read1_valid[i] = read1_entry[i*ENTRY_W+E_VALID];
      read1_gap[i] = read1_entry[i*ENTRY_W+E_GAP];
      read1_start[i] = read1_entry[i*ENTRY_W+E_START];
      read1_cur[i*SLOT_W+:SLOT_W] = read1_entry[i*ENTRY_W+E_CUR+:SLOT_W];
      read1_prev[i*SLOT_W+:SLOT_W] = read1_entry[i*ENTRY_W+E_PREV+:SLOT_W];
      read1_prev_ok[i] = read1_entry[i*ENTRY_W+E_PREV_OK];
      read1_phase[i*HFH_PH_W+:HFH_PH_W] = read1_entry[i*ENTRY_W+E_PHASE+:HFH_PH_W];
      read1_wait[i*SLOT_W+:SLOT_W] = read1_entry[i*ENTRY_W+E_WAIT+:SLOT_W];
      read1_lane[i*HFH_LANE_W+:HFH_LANE_W] = read1_entry[i*ENTRY_W+E_LANE+:HFH_LANE_W];
      read1_left = read1_entry[i*ENTRY_W+E_LEFT+:5];

      // Writes of the cycle before, in line order as in b_headers
      read1_up = 3'd0;
      for (k = 0; k < HFH_LINES; k = k + 1) begin
        read1_hit = read1_match_q[i*HFH_LINES+k];
        if (read1_hit && wb_commit[k]) begin
          read1_gap[i] = wb_advance[k];
          if (wb_first[k]) begin
            read1_valid[i] = 1'b1;
          end
          if (wb_first[k] || wb_direct[k]) begin
            read1_start[i] = 1'b0;
          end
        end
        if (read1_hit && wb_sess_set[k]) begin
          read1_cur[i*SLOT_W+:SLOT_W] = wb_sess_cur[k*SLOT_W+:SLOT_W];
          read1_prev[i*SLOT_W+:SLOT_W] = wb_sess_prev[k*SLOT_W+:SLOT_W];
          read1_prev_ok[i] = wb_sess_prev_ok[k];
          read1_phase[i*HFH_PH_W+:HFH_PH_W] = wb_sess_phase[k*HFH_PH_W+:HFH_PH_W];
          read1_wait[i*SLOT_W+:SLOT_W] = wb_sess_wait[k*SLOT_W+:SLOT_W];
        end
        if (read1_hit && wb_direct[k]) begin
          read1_lane[i*HFH_LANE_W+:HFH_LANE_W] = wb_lane[k*HFH_LANE_W+:HFH_LANE_W];
        end
        read1_up = read1_up + {2'd0, read1_hit && wb_direct[k]};
      end

      // The count plus u is 0 modulo 2^PKT_W when the count is PKT_FULL + 1 - u, and
      // PKT_FULL when it is PKT_FULL - u.
      for (u = 0; u < 5; u = u + 1) begin
        read1_up_hot[u] = read1_up == u[2:0];
      end
      read1_busy[i] = (read1_up_hot[0] && read1_entry[i*ENTRY_W+E_BUSY]) ||
          |(read1_up_hot[4:1] & ~read1_left[3:0]);
      read1_full[i] = |(read1_up_hot & read1_left);
    end
  end

  // LOST-REPORT READ
  // The channel of a lost report is decoded and matched against the header writes on
  // entry, like the stage 1 reads, so the promotion bit of the next cycle is read from
  // registers and reaches the lost terms ahead of the stage 1 decisions.
  reg [ CHANNELS-1:0] lost0_hot;
  reg [ CHANNELS-1:0] lost1_hot_q;
  reg [HFH_LINES-1:0] lost1_match_q;  // [k] the report meets registered write k
  reg [ CHANNELS-1:0] promote_column;

  always @* begin : b_lost0
    integer c;

    for (c = 0; c < CHANNELS; c = c + 1) begin
      lost0_hot[c] = lost0_channel == c[HFH_CH_W-1:0];
    end
  end

  // A channel above CHANNELS, possible only in formal runs, has no state and never
  // matches a write.
  always @(posedge clk or negedge rst_n) begin : b_lost1_select
    integer k;

    if (!rst_n) begin
      lost1_hot_q   <= {{(CHANNELS - 1) {1'b0}}, 1'b1};
      lost1_match_q <= {HFH_LINES{1'b1}};
    end else begin
      lost1_hot_q <= lost0_hot;
      for (k = 0; k < HFH_LINES; k = k + 1) begin
        lost1_match_q[k] <= |lost0_hot && lost0_channel == wr_channel[k*HFH_CH_W+:HFH_CH_W];
      end
    end
  end

  always @* begin : b_lost1
    integer c;
    integer k;

    for (c = 0; c < CHANNELS; c = c + 1) begin
      promote_column[c] = phase_q[c*HFH_PH_W+HFH_PH_PROMOTE];
    end
    lost1_promote = |(lost1_hot_q & promote_column);
    for (k = 0; k < HFH_LINES; k = k + 1) begin
      if (lost1_match_q[k] && wb_sess_set[k]) begin
        lost1_promote = wb_sess_phase[k*HFH_PH_W+HFH_PH_PROMOTE];
      end
    end
  end

endmodule
