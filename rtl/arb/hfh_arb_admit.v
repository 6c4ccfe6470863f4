// Lane admission reports: queued direct packets, diversions, follows and their write slot.

module hfh_arb_admit (
    clk,
    rst_n,
    clear,
    push_valid,
    push_seq,
    push_top,
    push_record,
    push_line,
    push_tag,
    push_cancel,
    push_epoch,
    push_channel,
    push_skip,
    push_gap,
    push_first,
    rec_valid,
    rec_channel,
    rec_tag,
    rec_deliver,
    rec_hold,
    fc_hit,
    fc_bad_hit,
    msg_admit_valid,
    msg_admit_divert,
    msg_admit_index,
    msg_admit_follow,
    chan_clear_valid,
    chan_clear_channel,
    stage0_valid,
    stage0_channel,
    stage1_valid,
    check_valid,
    read_channel,
    divert_busy,
    divert_wake,
    divert_apply,
    divert_channel,
    divert_value,
    divert_gap,
    divert_first,
    divert_record,
    toggle_valid,
    keep,
    report_channel,
    retire_order_error,
    queue_empty,
    queue_full
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hfh_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Channels kept in state; smaller only for formal runs
  parameter integer CHANNELS = HFH_CHANNELS;

  localparam L = HFH_LINES;
  localparam M = HFH_LANES;
  localparam DEPTH = 16;  // direct packets of one lane not yet retired
  localparam PTR_W = 4;
  localparam OPEN_W = 7;  // diversions of one channel between report and write slot

  // QUEUE ENTRY FIELDS
  localparam E_SEQ = 0;
  localparam E_TOP = E_SEQ + HFH_SEQ_W;
  localparam E_RECORD = E_TOP + 3;
  localparam E_LINE = E_RECORD + 1;
  localparam E_TAG = E_LINE + HFH_LINE_W;
  localparam E_CANCEL = E_TAG + HFH_TAG_W;
  localparam E_CHANNEL = E_CANCEL + 1;
  localparam E_SKIP = E_CHANNEL + HFH_CH_W;
  localparam E_GAP = E_SKIP + HFH_SKIP_W;
  localparam E_FIRST = E_GAP + 1;
  localparam E_W = E_FIRST + 1;

  input wire clk;
  input wire rst_n;
  input wire clear;

  // DIRECT DECISIONS, WRITTEN AT THE END OF STAGE 1
  input wire [M-1:0] push_valid;
  input wire [M*HFH_SEQ_W-1:0] push_seq;  // s of the packet, modulo 2^64
  input wire [M*3-1:0] push_top;
  input wire [M-1:0] push_record;  // the packet is its line's pending winner
  input wire [M*HFH_LINE_W-1:0] push_line;
  input wire [M*HFH_TAG_W-1:0] push_tag;
  input wire [M-1:0] push_cancel;  // its own check failed with its header
  // The epoch goes to the lanes with the decision. Only the lane uses it.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [M-1:0] push_epoch;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [M*HFH_CH_W-1:0] push_channel;
  input wire [L*HFH_SKIP_W-1:0] push_skip;  // skip of a line packet's decision
  input wire [L-1:0] push_gap;  // gap flag of a line packet's decision
  input wire [L-1:0] push_first;  // a line packet is the first after a reset

  // PENDING WINNERS
  input wire [L-1:0] rec_valid;
  input wire [L*HFH_CH_W-1:0] rec_channel;
  input wire [L*HFH_TAG_W-1:0] rec_tag;
  input wire [L-1:0] rec_deliver;
  input wire [L-1:0] rec_hold;
  input wire [L-1:0] fc_hit;  // the record of line l resolves this cycle
  input wire [L-1:0] fc_bad_hit;  // the record of line l fails its check this cycle

  // ADMISSION REPORTS
  input wire [M-1:0] msg_admit_valid;
  input wire [M-1:0] msg_admit_divert;
  input wire [M*HFH_CNT_W-1:0] msg_admit_index;
  input wire [M-1:0] msg_admit_follow;

  // CHANNEL RESET
  input wire chan_clear_valid;
  input wire [HFH_CH_W-1:0] chan_clear_channel;

  // HEADERS AND CHECKS IN FLIGHT
  input wire [L-1:0] stage0_valid;
  input wire [L*HFH_CH_W-1:0] stage0_channel;
  input wire [L-1:0] stage1_valid;
  input wire [L-1:0] check_valid;  // a frame check of line l is in stage 1

  // DIVERSIONS IN FLIGHT, READ FOR THE STAGE 1 HEADERS
  input wire [L*HFH_CH_W-1:0] read_channel;
  output reg [L-1:0] divert_busy;
  output reg [CHANNELS-1:0] divert_wake;  // the last diversion of the channel left last cycle

  // WRITE SLOT
  output wire divert_apply;  // E of divert_channel becomes divert_value
  output wire [HFH_CH_W-1:0] divert_channel;
  output wire [HFH_SEQ_W-1:0] divert_value;
  output wire divert_gap;  // gap pending of divert_channel with the E write
  output wire divert_first;  // a first packet diverted at its first message
  output reg [L-1:0] divert_record;  // record end of line l becomes divert_value
  output wire toggle_valid;  // the epoch of divert_channel toggles
  output reg [L-1:0] keep;  // a bad check of the record of line l restores nothing

  // READ BY THE BOUND CHECKER
  output wire [M*HFH_CH_W-1:0] report_channel;
  output wire [M-1:0] retire_order_error;
  output wire [M-1:0] queue_empty;
  output wire [M-1:0] queue_full;  // a push now would overflow

  // WRITE SLOT REGISTERS
  // Every leading diversion and every follow that moves a record end passes one write slot
  // per cycle. A lane keeps one waiting entry, and the slot takes the lowest lane whose
  // entry is due and whose channel has nothing in flight, so a busy channel holds back
  // only its own lane.
  reg [M-1:0] wait_q;
  reg [M-1:0] wait_young_q;  // retired in the cycle of its report
  reg [M-1:0] wait_lead_q;  // a leading diversion, not a follow
  reg [M-1:0] wait_ignore_q;
  reg [M-1:0] wait_void_q;
  reg [M-1:0] wait_gap_q;
  reg [M-1:0] wait_first_q;
  reg [M*HFH_SEQ_W-1:0] wait_value_q;
  reg [M*HFH_CH_W-1:0] wait_channel_q;
  reg [M-1:0] wait_record_q;
  reg [M*HFH_LINE_W-1:0] wait_line_q;
  reg [M*HFH_TAG_W-1:0] wait_tag_q;

  // RETIRED ENTRIES PER LANE
  reg [M-1:0] retire;
  reg [M-1:0] retire_need;  // the retired entry takes the write slot
  reg [M-1:0] retire_lead;
  reg [M-1:0] retire_ignore;
  reg [M-1:0] retire_gap;  // the lane delivered nothing, so the decision's gap flag stands
  reg [M-1:0] retire_first;  // the lane delivered nothing of a first packet
  reg [M-1:0] retire_young;
  reg [M*HFH_SEQ_W-1:0] retire_value;
  reg [M*E_W-1:0] retire_entry;

  reg [M-1:0] report_divert;  // a diversion or follow is reported now
  reg [M-1:0] retire_open;  // a reported diversion retires without the write slot

  reg [M-1:0] pick;
  reg [HFH_LANE_W-1:0] pick_index;
  wire [M-1:0] leave;  // the waiting entry leaves now, through the slot or dropped
  wire covering;  // the slot writes E now, so queued packets of its lane and channel follow it

  // A diversion of a pending winner whose bad check is applied must not write E, because
  // the restore of E must stand.
  function automatic failed;
    input record;
    input [HFH_LINE_W-1:0] line;
    input [HFH_TAG_W-1:0] tag;
    input [L-1:0] bad_hit;
    input [L-1:0] valid;
    input [L*HFH_TAG_W-1:0] tags;
    integer l;
    begin
      failed = 1'b0;
      for (l = 0; l < L; l = l + 1) begin
        if (record && bad_hit[l] && valid[l] && line == l[HFH_LINE_W-1:0] &&
            tag == tags[l*HFH_TAG_W+:HFH_TAG_W]) begin
          failed = 1'b1;
        end
      end
    end
  endfunction

  function automatic winner;
    input record;
    input [HFH_LINE_W-1:0] line;
    input [HFH_TAG_W-1:0] tag;
    input [L-1:0] valid;
    input [L*HFH_TAG_W-1:0] tags;
    integer l;
    begin
      winner = 1'b0;
      for (l = 0; l < L; l = l + 1) begin
        if (record && valid[l] && line == l[HFH_LINE_W-1:0] &&
            tag == tags[l*HFH_TAG_W+:HFH_TAG_W]) begin
          winner = 1'b1;
        end
      end
    end
  endfunction

  // DIRECT PACKETS PER LANE
  genvar gm;
  generate
    for (gm = 0; gm < M; gm = gm + 1) begin : g_lane
      reg [E_W-1:0] entry_q[0:DEPTH-1];
      reg [HFH_CNT_W-1:0] index_q[0:DEPTH-1];
      reg [DEPTH-1:0] live_q;  // pushed and not yet retired
      reg [DEPTH-1:0] reported_q;
      reg [DEPTH-1:0] divert_q;
      reg [DEPTH-1:0] follow_q;
      reg [DEPTH-1:0] cover_q;  // behind a leading diversion of its channel that wrote E
      reg [DEPTH-1:0] void_q;  // its channel was reset
      reg [PTR_W-1:0] wr_q;
      reg [PTR_W-1:0] rd_q;  // next entry to be reported
      reg [PTR_W-1:0] rt_q;  // next entry to be retired
      reg [PTR_W:0] unreported_q;
      reg [PTR_W:0] occupied_q;

      wire [PTR_W-1:0] newest = wr_q - 1'b1;
      wire push = push_valid[gm];
      wire report = msg_admit_valid[gm] && unreported_q != {(PTR_W + 1) {1'b0}};
      wire [E_W-1:0] push_entry = {
        gm < L ? push_first[gm%L] : 1'b0,
        gm < L ? push_gap[gm%L] : 1'b0,
        gm < L ? push_skip[(gm%L)*HFH_SKIP_W+:HFH_SKIP_W] : {HFH_SKIP_W{1'b0}},
        push_channel[gm*HFH_CH_W+:HFH_CH_W],
        push_cancel[gm],
        push_tag[gm*HFH_TAG_W+:HFH_TAG_W],
        push_line[gm*HFH_LINE_W+:HFH_LINE_W],
        push_record[gm],
        push_top[gm*3+:3],
        push_seq[gm*HFH_SEQ_W+:HFH_SEQ_W]
      };
      reg cancel_newest;
      reg [DEPTH-1:0] cover_set;
      reg [DEPTH-1:0] void_set;

      // HEAD OF THE RETIRE POINTER
      // The report of the oldest entry is used in its own cycle, so a diversion reaches the
      // write slot as early as it did before follows were kept in the queue.
      reg [E_W-1:0] head;
      reg head_ready;
      reg head_divert;
      reg head_follow;
      reg [HFH_CNT_W-1:0] head_index;
      reg head_void;
      reg head_pending;  // a leading diversion of the channel from this lane waits for its slot
      reg head_legal;
      reg head_winner;
      reg [HFH_SEQ_W-1:0] head_mask;
      reg slot_ready;

      always @* begin : b_head
        integer l;
        reg [HFH_CH_W-1:0] channel;

        head = entry_q[rt_q];
        channel = head[E_CHANNEL+:HFH_CH_W];
        if (reported_q[rt_q]) begin
          head_ready  = live_q[rt_q];
          head_divert = divert_q[rt_q];
          head_follow = follow_q[rt_q];
          head_index  = index_q[rt_q];
        end else begin
          head_ready  = live_q[rt_q] && report && rd_q == rt_q;
          head_divert = msg_admit_divert[gm];
          head_follow = msg_admit_follow[gm];
          head_index  = msg_admit_index[gm*HFH_CNT_W+:HFH_CNT_W];
        end
        head_void = void_q[rt_q] || (chan_clear_valid && chan_clear_channel == channel);
        head_pending = wait_q[gm] && wait_lead_q[gm] && !wait_ignore_q[gm] &&
            !wait_void_q[gm] && wait_channel_q[gm*HFH_CH_W+:HFH_CH_W] == channel;
        head_legal = head_follow && (cover_q[rt_q] || head_pending);
        head_winner = winner(
          head[E_RECORD],
          head[E_LINE+:HFH_LINE_W],
          head[E_TAG+:HFH_TAG_W],
          rec_valid & ~fc_bad_hit,
          rec_tag
        );
        head_mask = {HFH_SEQ_W{1'b1}} >> {3'd7 - head[E_TOP+:3], 3'b000};
        slot_ready = !wait_q[gm] || leave[gm];

        retire_need[gm] = head_divert && !head_void && (!head_legal || head_winner);
        retire[gm] = head_ready && (!retire_need[gm] || slot_ready);
        retire_open[gm] = retire[gm] && head_divert && !retire_need[gm];
        report_divert[gm] = report && msg_admit_divert[gm];
        retire_lead[gm] = !head_legal;
        retire_ignore[gm] = head[E_CANCEL] || failed(
          head[E_RECORD],
          head[E_LINE+:HFH_LINE_W],
          head[E_TAG+:HFH_TAG_W],
          fc_bad_hit,
          rec_valid,
          rec_tag
        );
        retire_value[gm*HFH_SEQ_W+:HFH_SEQ_W] = (head[E_SEQ+:HFH_SEQ_W] +
            {{(HFH_SEQ_W - HFH_CNT_W) {1'b0}}, head_index}) & head_mask;
        retire_gap[gm] = head[E_GAP] && head_index == head[E_SKIP+:HFH_SKIP_W];
        retire_first[gm] = head[E_FIRST] && head_index == head[E_SKIP+:HFH_SKIP_W];
        retire_young[gm] = !reported_q[rt_q];
        retire_entry[gm*E_W+:E_W] = head;

        // A pending winner is the newest direct packet of its lane, so only that entry can
        // belong to a failed record.
        cancel_newest = 1'b0;
        for (l = 0; l < L; l = l + 1) begin
          if (fc_bad_hit[l] && rec_valid[l] && entry_q[newest][E_RECORD] &&
              entry_q[newest][E_LINE+:HFH_LINE_W] == l[HFH_LINE_W-1:0] &&
              entry_q[newest][E_TAG+:HFH_TAG_W] == rec_tag[l*HFH_TAG_W+:HFH_TAG_W] &&
              ((gm < L && rec_deliver[l] && gm == l) || (gm == M - 1 && rec_hold[l]))) begin
            cancel_newest = live_q[newest];
          end
        end
      end

      // A covered entry or one behind a waiting leading diversion of its channel was decided
      // before that diversion wrote E, so its lane must have diverted it whole.
      assign retire_order_error[gm] = retire[gm] && !head_void &&
          (cover_q[rt_q] || head_pending) && !(head_divert && head_follow);
      assign report_channel[gm*HFH_CH_W+:HFH_CH_W] = entry_q[rd_q][E_CHANNEL+:HFH_CH_W];

      always @* begin : b_sets
        integer j;

        for (j = 0; j < DEPTH; j = j + 1) begin
          cover_set[j] = covering && pick[gm] && live_q[j] &&
              entry_q[j][E_CHANNEL+:HFH_CH_W] == divert_channel;
          void_set[j] = chan_clear_valid && live_q[j] &&
              entry_q[j][E_CHANNEL+:HFH_CH_W] == chan_clear_channel;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wr_q <= {PTR_W{1'b0}};
          rd_q <= {PTR_W{1'b0}};
          rt_q <= {PTR_W{1'b0}};
          unreported_q <= {(PTR_W + 1) {1'b0}};
          occupied_q <= {(PTR_W + 1) {1'b0}};
          live_q <= {DEPTH{1'b0}};
          reported_q <= {DEPTH{1'b0}};
          cover_q <= {DEPTH{1'b0}};
          void_q <= {DEPTH{1'b0}};
        end else if (clear) begin
          wr_q <= {PTR_W{1'b0}};
          rd_q <= {PTR_W{1'b0}};
          rt_q <= {PTR_W{1'b0}};
          unreported_q <= {(PTR_W + 1) {1'b0}};
          occupied_q <= {(PTR_W + 1) {1'b0}};
          live_q <= {DEPTH{1'b0}};
          reported_q <= {DEPTH{1'b0}};
          cover_q <= {DEPTH{1'b0}};
          void_q <= {DEPTH{1'b0}};
        end else begin
          cover_q <= cover_q | cover_set;
          void_q  <= void_q | void_set;
          if (report) begin
            rd_q <= rd_q + 1'b1;
            reported_q[rd_q] <= 1'b1;
          end
          if (retire[gm]) begin
            rt_q <= rt_q + 1'b1;
            live_q[rt_q] <= 1'b0;
          end
          if (push) begin
            wr_q <= wr_q + 1'b1;
            live_q[wr_q] <= 1'b1;
            reported_q[wr_q] <= 1'b0;
            cover_q[wr_q] <= 1'b0;
            void_q[wr_q] <= 1'b0;
          end
          unreported_q <= unreported_q + {{PTR_W{1'b0}}, push} - {{PTR_W{1'b0}}, report};
          occupied_q   <= occupied_q + {{PTR_W{1'b0}}, push} - {{PTR_W{1'b0}}, retire[gm]};
        end
      end

      always @(posedge clk) begin
        if (report) begin
          divert_q[rd_q] <= msg_admit_divert[gm];
          follow_q[rd_q] <= msg_admit_follow[gm];
          index_q[rd_q]  <= msg_admit_index[gm*HFH_CNT_W+:HFH_CNT_W];
        end
        if (cancel_newest) begin
          entry_q[newest][E_CANCEL] <= 1'b1;
        end
        if (push) begin
          entry_q[wr_q] <= push_entry;
        end
      end

      assign queue_empty[gm] = unreported_q == {(PTR_W + 1) {1'b0}};
      assign queue_full[gm]  = occupied_q == DEPTH[PTR_W:0] && !retire[gm];
    end
  endgenerate

  // DIVERSIONS IN FLIGHT PER CHANNEL
  // A channel counts its diversions from the report until they retire or leave the write
  // slot. Its headers meanwhile see a packet in the lanes, so none goes direct on another
  // lane or the hold lane with the E that the diversion is about to move back. The lane
  // may already have sent msg_done for the diverted packet. The channel is woken when the
  // count returns to zero, because an offer answered HOLD meanwhile may see no other write.
  reg [CHANNELS*OPEN_W-1:0] open_q;
  reg [CHANNELS-1:0] open_busy;

  always @* begin : b_busy
    integer c;
    integer i;
    integer m;
    reg [HFH_CH_W-1:0] channel;

    for (c = 0; c < CHANNELS; c = c + 1) begin
      open_busy[c] = open_q[c*OPEN_W+:OPEN_W] != {OPEN_W{1'b0}};
    end
    for (i = 0; i < L; i = i + 1) begin
      channel = read_channel[i*HFH_CH_W+:HFH_CH_W];
      divert_busy[i] = open_busy[channel];
      for (m = 0; m < M; m = m + 1) begin
        if (report_divert[m] && report_channel[m*HFH_CH_W+:HFH_CH_W] == channel) begin
          divert_busy[i] = 1'b1;
        end
      end
    end
  end

  // One decoder per writer gives a one-hot enable over the channels, computed once.
  reg [M*CHANNELS-1:0] open_up;
  reg [M*CHANNELS-1:0] open_down;
  reg [M*CHANNELS-1:0] open_slot;

  always @* begin : b_open_enables
    integer c;
    integer m;

    for (c = 0; c < CHANNELS; c = c + 1) begin
      for (m = 0; m < M; m = m + 1) begin
        open_up[m*CHANNELS+c] = report_divert[m] &&
            report_channel[m*HFH_CH_W+:HFH_CH_W] == c[HFH_CH_W-1:0];
        open_down[m*CHANNELS+c] = retire_open[m] &&
            retire_entry[m*E_W+E_CHANNEL+:HFH_CH_W] == c[HFH_CH_W-1:0];
        open_slot[m*CHANNELS+c] = leave[m] &&
            wait_channel_q[m*HFH_CH_W+:HFH_CH_W] == c[HFH_CH_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin : b_open
    integer c;
    integer m;
    reg [OPEN_W-1:0] count;

    if (!rst_n) begin
      open_q <= {(CHANNELS * OPEN_W) {1'b0}};
      divert_wake <= {CHANNELS{1'b0}};
    end else if (clear) begin
      open_q <= {(CHANNELS * OPEN_W) {1'b0}};
      divert_wake <= {CHANNELS{1'b0}};
    end else begin
      for (c = 0; c < CHANNELS; c = c + 1) begin
        count = open_q[c*OPEN_W+:OPEN_W];
        for (m = 0; m < M; m = m + 1) begin
          count = count + {{(OPEN_W - 1) {1'b0}}, open_up[m*CHANNELS+c]} -
              {{(OPEN_W - 1) {1'b0}}, open_down[m*CHANNELS+c]} -
              {{(OPEN_W - 1) {1'b0}}, open_slot[m*CHANNELS+c]};
        end
        open_q[c*OPEN_W+:OPEN_W] <= count;
        divert_wake[c] <= open_busy[c] && count == {OPEN_W{1'b0}};
      end
    end
  end

  // WAITING ENTRIES
  reg  [M-1:0] wait_fail;
  reg  [M-1:0] wait_clear;
  reg  [M-1:0] wait_block;  // a header, candidate or winner check of the channel is in flight
  wire [M-1:0] wait_drop = wait_q & (wait_void_q | wait_clear);
  wire [M-1:0] wait_due = wait_q & ~wait_young_q & ~wait_drop & ~wait_block;

  always @* begin : b_wait_checks
    integer m;
    integer l;
    reg [HFH_CH_W-1:0] channel;

    for (m = 0; m < M; m = m + 1) begin
      channel = wait_channel_q[m*HFH_CH_W+:HFH_CH_W];
      wait_fail[m] = failed(
        wait_record_q[m],
        wait_line_q[m*HFH_LINE_W+:HFH_LINE_W],
        wait_tag_q[m*HFH_TAG_W+:HFH_TAG_W],
        fc_bad_hit,
        rec_valid,
        rec_tag
      );
      wait_clear[m] = chan_clear_valid && channel == chan_clear_channel;
      wait_block[m] = 1'b0;
      for (l = 0; l < L; l = l + 1) begin
        if ((check_valid[l] && rec_valid[l] && rec_channel[l*HFH_CH_W+:HFH_CH_W] == channel) ||
            (stage1_valid[l] && read_channel[l*HFH_CH_W+:HFH_CH_W] == channel) ||
            (stage0_valid[l] && stage0_channel[l*HFH_CH_W+:HFH_CH_W] == channel)) begin
          wait_block[m] = 1'b1;
        end
      end
    end
  end

  always @* begin : b_pick
    integer m;

    pick = {M{1'b0}};
    pick_index = {HFH_LANE_W{1'b0}};
    for (m = M - 1; m >= 0; m = m - 1) begin
      if (wait_due[m]) begin
        pick = {M{1'b0}};
        pick[m] = 1'b1;
        pick_index = m[HFH_LANE_W-1:0];
      end
    end
  end

  assign leave = pick | wait_drop;

  // WRITE SLOT
  // The slot waits while a header or frame check of its channel is in flight, so an E write
  // or a toggle never meets a header of the channel in stage 0 or 1. An entry of a reset
  // channel does neither and leaves at once, without the slot.
  wire apply_done = |wait_due;
  wire apply_lead = wait_lead_q[pick_index];
  wire apply_ignore = wait_ignore_q[pick_index] || wait_fail[pick_index];
  wire apply_record = wait_record_q[pick_index];
  wire [HFH_LINE_W-1:0] apply_line = wait_line_q[pick_index*HFH_LINE_W+:HFH_LINE_W];
  wire [HFH_TAG_W-1:0] apply_tag = wait_tag_q[pick_index*HFH_TAG_W+:HFH_TAG_W];

  assign divert_apply = apply_done && apply_lead && !apply_ignore;
  // Only an E write toggles. If an ignored diversion toggled too, a packet decided before
  // that toggle could follow it on the lane and be applied as a leading diversion later,
  // while a packet decided between the two writes would carry the new epoch and overtake it.
  assign toggle_valid = divert_apply;
  assign covering = divert_apply;
  assign divert_channel = wait_channel_q[pick_index*HFH_CH_W+:HFH_CH_W];
  assign divert_value = wait_value_q[pick_index*HFH_SEQ_W+:HFH_SEQ_W];
  assign divert_gap = wait_gap_q[pick_index];
  assign divert_first = wait_first_q[pick_index];

  always @* begin : b_record
    integer l;

    for (l = 0; l < L; l = l + 1) begin
      divert_record[l] = apply_done && !apply_ignore && apply_record && rec_valid[l] &&
          apply_line == l[HFH_LINE_W-1:0] && rec_tag[l*HFH_TAG_W+:HFH_TAG_W] == apply_tag;
    end
  end

  // MARKED RECORDS
  // Any other pending winner of the channel was decided after the diverted packet, so after
  // this E write its bad check must leave E and gap pending as the diversion set them. It is
  // a packet that follows on the diverting lane or a heartbeat that moved E.
  reg [L-1:0] keep_set;

  always @* begin : b_keep
    integer l;

    for (l = 0; l < L; l = l + 1) begin
      keep_set[l] = covering && rec_valid[l] &&
          rec_channel[l*HFH_CH_W+:HFH_CH_W] == divert_channel && !divert_record[l];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      keep <= {L{1'b0}};
    end else if (clear) begin
      keep <= {L{1'b0}};
    end else begin
      keep <= (keep & ~fc_hit) | keep_set;
    end
  end

  always @(posedge clk or negedge rst_n) begin : b_wait
    integer m;

    if (!rst_n) begin
      wait_q <= {M{1'b0}};
      wait_young_q <= {M{1'b0}};
    end else if (clear) begin
      wait_q <= {M{1'b0}};
      wait_young_q <= {M{1'b0}};
    end else begin
      wait_q <= wait_q & ~leave;
      wait_young_q <= {M{1'b0}};
      for (m = 0; m < M; m = m + 1) begin
        if (retire[m] && retire_need[m]) begin
          wait_q[m] <= 1'b1;
          wait_young_q[m] <= retire_young[m];
        end
      end
    end
  end

  always @(posedge clk) begin : b_wait_fields
    integer m;
    reg [E_W-1:0] entry;

    wait_ignore_q <= wait_ignore_q | wait_fail;
    wait_void_q   <= wait_void_q | wait_clear;
    for (m = 0; m < M; m = m + 1) begin
      entry = retire_entry[m*E_W+:E_W];
      if (retire[m] && retire_need[m]) begin
        wait_lead_q[m] <= retire_lead[m];
        wait_ignore_q[m] <= retire_lead[m] && retire_ignore[m];
        wait_void_q[m] <= 1'b0;
        wait_gap_q[m] <= retire_gap[m];
        wait_first_q[m] <= retire_first[m];
        wait_value_q[m*HFH_SEQ_W+:HFH_SEQ_W] <= retire_value[m*HFH_SEQ_W+:HFH_SEQ_W];
        wait_channel_q[m*HFH_CH_W+:HFH_CH_W] <= entry[E_CHANNEL+:HFH_CH_W];
        wait_record_q[m] <= entry[E_RECORD];
        wait_line_q[m*HFH_LINE_W+:HFH_LINE_W] <= entry[E_LINE+:HFH_LINE_W];
        wait_tag_q[m*HFH_TAG_W+:HFH_TAG_W] <= entry[E_TAG+:HFH_TAG_W];
      end
    end
  end

endmodule
