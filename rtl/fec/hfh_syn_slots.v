// Slot table: position states, freeze and close, suspect rows, jobs and slot release.

module hfh_syn_slots (
    clk,
    rst_n,
    clear,
    csr_fec_settle,
    csr_block_timeout,
    take_valid,
    take_slot,
    take_channel,
    take_block,
    take_k,
    take_n,
    take_b,
    add_valid,
    add_slot,
    add_pos,
    drop_valid,
    drop_slot,
    drop_pos,
    evt_valid,
    evt_slot,
    evt_pos,
    evt_resolve,
    evt_bad,
    evt_entry,
    rblk_valid,
    rblk_channel,
    rblk_block,
    row_done_valid,
    row_done_row,
    row_done_stored,
    row_done_usable,
    copy_valid,
    copy_ready,
    copy_data,
    chan_clear_valid,
    chan_clear_channel,
    fix_slot_done_valid,
    fix_slot_done_slot,
    slot_busy,
    slot_accum,
    slot_take,
    slot_epoch,
    slot_channel,
    slot_block,
    slot_k,
    slot_n,
    slot_b,
    pos_state,
    syn_job_valid,
    syn_job_slot,
    syn_job_data,
    syn_fix_skip,
    syn_fail_valid,
    syn_fail_channel,
    fin_valid,
    fin_channel,
    fin_block,
    sus_free_valid,
    sus_free_row,
    fec_busy,
    ev_complete,
    ev_fast,
    ev_slow
);

  `include "hfh_defs.vh"
  `include "hfh_fec_defs.vh"

  localparam LINES = 3;
  localparam ENTRY_W = 3;
  localparam SLOT_W = HFH_SLOT_W;
  localparam POS_W = HFH_FEC_POS_W;
  localparam BLK_W = HFH_FEC_BLK_W;
  localparam KN_W = HFH_FEC_KN_W;
  localparam POSITIONS = HFH_FEC_POSITIONS;
  localparam ROWS = HFH_FEC_SUS_PER_SLOT;
  localparam ROW_IDX_W = HFH_FEC_SUS_IDX_W;
  localparam CHANNELS = HFH_CHANNELS;
  localparam COPY_W = ENTRY_W + HFH_SUS_ROW_W + 1;
  localparam EPOCH_W = 4;

  // Position states
  localparam STATE_W = 2;
  localparam [STATE_W-1:0] POS_EMPTY = 2'd0;
  localparam [STATE_W-1:0] POS_IN = 2'd2;
  localparam [STATE_W-1:0] POS_SUSPECT = 2'd3;

  // Slot states
  localparam SLOT_ST_W = 3;
  localparam [SLOT_ST_W-1:0] SLOT_FREE = 3'd0;
  localparam [SLOT_ST_W-1:0] SLOT_ACCUM = 3'd1;
  localparam [SLOT_ST_W-1:0] SLOT_WAIT = 3'd2;  // frozen or closed, rows still being written
  localparam [SLOT_ST_W-1:0] SLOT_JOB = 3'd3;
  localparam [SLOT_ST_W-1:0] SLOT_DRAIN = 3'd4;  // rows returned, then free

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire [15:0] csr_fec_settle;
  input wire [23:0] csr_block_timeout;

  input wire take_valid;
  input wire [SLOT_W-1:0] take_slot;
  input wire [HFH_CH_W-1:0] take_channel;
  input wire [BLK_W-1:0] take_block;
  input wire [KN_W-1:0] take_k;
  input wire [KN_W-1:0] take_n;
  input wire [7:0] take_b;
  input wire add_valid;
  input wire [SLOT_W-1:0] add_slot;
  input wire [POS_W-1:0] add_pos;
  input wire [LINES-1:0] drop_valid;
  input wire [LINES*SLOT_W-1:0] drop_slot;
  input wire [LINES*POS_W-1:0] drop_pos;

  input wire [LINES-1:0] evt_valid;
  input wire [LINES*SLOT_W-1:0] evt_slot;
  input wire [LINES*POS_W-1:0] evt_pos;
  input wire [LINES-1:0] evt_resolve;
  input wire [LINES-1:0] evt_bad;
  input wire [LINES*ENTRY_W-1:0] evt_entry;

  input wire rblk_valid;
  input wire [HFH_CH_W-1:0] rblk_channel;
  input wire [BLK_W-1:0] rblk_block;

  input wire row_done_valid;
  input wire [HFH_SUS_ROW_W-1:0] row_done_row;
  input wire row_done_stored;
  input wire row_done_usable;

  output wire [LINES-1:0] copy_valid;
  input wire [LINES-1:0] copy_ready;
  output wire [LINES*COPY_W-1:0] copy_data;

  input wire chan_clear_valid;
  input wire [HFH_CH_W-1:0] chan_clear_channel;
  input wire fix_slot_done_valid;
  input wire [SLOT_W-1:0] fix_slot_done_slot;

  output reg [HFH_SLOTS-1:0] slot_busy;
  output reg [HFH_SLOTS-1:0] slot_accum;
  output wire [HFH_SLOTS-1:0] slot_take;
  output wire [HFH_SLOTS*EPOCH_W-1:0] slot_epoch;
  output wire [HFH_SLOTS*HFH_CH_W-1:0] slot_channel;
  output wire [HFH_SLOTS*BLK_W-1:0] slot_block;
  output wire [HFH_SLOTS*KN_W-1:0] slot_k;
  output wire [HFH_SLOTS*KN_W-1:0] slot_n;
  output wire [HFH_SLOTS*8-1:0] slot_b;
  output wire [HFH_SLOTS*POSITIONS*STATE_W-1:0] pos_state;

  output reg syn_job_valid;
  output reg [SLOT_W-1:0] syn_job_slot;
  output reg [HFH_FEC_JOB_W-1:0] syn_job_data;
  output wire [HFH_SLOTS*POSITIONS-1:0] syn_fix_skip;
  output reg syn_fail_valid;
  output reg [HFH_CH_W-1:0] syn_fail_channel;
  output reg fin_valid;
  output reg [HFH_CH_W-1:0] fin_channel;
  output reg [BLK_W-1:0] fin_block;
  output reg sus_free_valid;
  output reg [HFH_SUS_ROW_W-1:0] sus_free_row;
  output reg [CHANNELS-1:0] fec_busy;
  output reg [HFH_EV_CNT_W-1:0] ev_complete;
  output reg ev_fast;
  output reg ev_slow;


  // SLOT TABLE
  reg [SLOT_ST_W-1:0] st[0:HFH_SLOTS-1];
  reg [HFH_CH_W-1:0] channel[0:HFH_SLOTS-1];
  reg [BLK_W-1:0] block[0:HFH_SLOTS-1];
  reg [KN_W-1:0] code_k[0:HFH_SLOTS-1];
  reg [KN_W-1:0] code_n[0:HFH_SLOTS-1];
  reg [7:0] root_b[0:HFH_SLOTS-1];
  reg [KN_W-1:0] in_count[0:HFH_SLOTS-1];
  reg [KN_W-1:0] sus_count[0:HFH_SLOTS-1];
  reg [ROW_IDX_W:0] rows_used[0:HFH_SLOTS-1];
  wire [POSITIONS*STATE_W-1:0] pstate[0:HFH_SLOTS-1];
  wire [POSITIONS-1:0] skip[0:HFH_SLOTS-1];
  wire [POSITIONS-1:0] new_in[0:HFH_SLOTS-1];
  wire [ROWS*POS_W-1:0] row_pos[0:HFH_SLOTS-1];
  wire [ROWS-1:0] row_pending[0:HFH_SLOTS-1];
  wire [ROWS-1:0] row_stored[0:HFH_SLOTS-1];
  wire [ROWS-1:0] row_usable[0:HFH_SLOTS-1];
  reg [23:0] timer[0:HFH_SLOTS-1];
  reg [15:0] settle[0:HFH_SLOTS-1];
  reg [HFH_SLOTS-1:0] settling;
  reg [HFH_SLOTS-1:0] slow;
  reg [HFH_SLOTS-1:0] cleared;
  reg [HFH_SLOTS-1:0] fin_due;
  reg [HFH_SLOTS-1:0] fail_due;
  reg [ROW_IDX_W:0] drain_row[0:HFH_SLOTS-1];
  reg [EPOCH_W-1:0] epoch[0:HFH_SLOTS-1];  // changes when the slot is freed

  wire [HFH_SLOTS*POSITIONS-1:0] table_arriving;
  wire [HFH_SLOTS*ROWS*POS_W-1:0] table_row_pos;
  wire [HFH_SLOTS*ROWS-1:0] table_row_pending;
  wire [HFH_SLOTS*ROWS-1:0] table_row_stored;
  wire [HFH_SLOTS*ROWS-1:0] table_row_usable;
  wire [HFH_SLOTS-1:0] slot_open;
  wire [HFH_SLOTS-1:0] slot_used;
  wire [HFH_SLOTS-1:0] slot_release;
  reg drain_found;
  reg [SLOT_W-1:0] drain_slot;

  genvar gs;
  generate
    for (gs = 0; gs < HFH_SLOTS; gs = gs + 1) begin : g_out
      assign slot_take[gs] = take_valid & (take_slot == gs);
      assign slot_epoch[gs*EPOCH_W+:EPOCH_W] = epoch[gs];
      assign slot_channel[gs*HFH_CH_W+:HFH_CH_W] = channel[gs];
      assign slot_block[gs*BLK_W+:BLK_W] = block[gs];
      assign slot_k[gs*KN_W+:KN_W] = code_k[gs];
      assign slot_n[gs*KN_W+:KN_W] = code_n[gs];
      assign slot_b[gs*8+:8] = root_b[gs];
      assign pstate[gs] = pos_state[gs*POSITIONS*STATE_W+:POSITIONS*STATE_W];
      assign skip[gs] = syn_fix_skip[gs*POSITIONS+:POSITIONS];
      assign new_in[gs] = table_arriving[gs*POSITIONS+:POSITIONS];
      assign row_pos[gs] = table_row_pos[gs*ROWS*POS_W+:ROWS*POS_W];
      assign row_pending[gs] = table_row_pending[gs*ROWS+:ROWS];
      assign row_stored[gs] = table_row_stored[gs*ROWS+:ROWS];
      assign row_usable[gs] = table_row_usable[gs*ROWS+:ROWS];
      assign slot_open[gs] = (st[gs] == SLOT_ACCUM) | (st[gs] == SLOT_WAIT);
      assign slot_used[gs] = (st[gs] != SLOT_FREE);
      assign slot_release[gs] = drain_found & (drain_slot == gs) & (drain_row[gs] == ROWS);
    end
  endgenerate

  function automatic later;
    input [BLK_W-1:0] a;
    input [BLK_W-1:0] b;
    reg [BLK_W-1:0] diff;
    begin
      diff  = a - b;
      later = (diff != {BLK_W{1'b0}}) & ~diff[BLK_W-1];
    end
  endfunction

  // COPY REQUESTS
  // Every bad copy that was added goes to the copier, which releases its ring record. Only
  // the first 16 suspects of an accumulating or waiting slot get a row.
  reg [LINES-1:0] copy_push;
  reg [LINES*COPY_W-1:0] copy_word;
  wire [LINES-1:0] cq_empty;
  reg [KN_W-1:0] in_add[0:HFH_SLOTS-1];
  reg [KN_W-1:0] sus_add[0:HFH_SLOTS-1];
  reg [ROW_IDX_W:0] next_row[0:HFH_SLOTS-1];
  reg [SLOT_W-1:0] e_slot;
  reg row_ok;

  always @* begin : copy_requests
    integer l;
    integer s;
    for (s = 0; s < HFH_SLOTS; s = s + 1) begin
      next_row[s] = rows_used[s];
      in_add[s]   = {KN_W{1'b0}};
      sus_add[s]  = {KN_W{1'b0}};
    end
    copy_push = {LINES{1'b0}};
    copy_word = {(LINES * COPY_W) {1'b0}};
    for (l = 0; l < LINES; l = l + 1) begin
      e_slot = evt_slot[l*SLOT_W+:SLOT_W];
      row_ok = ((st[e_slot] == SLOT_ACCUM) | (st[e_slot] == SLOT_WAIT)) & (next_row[e_slot] < ROWS);
      if (evt_valid[l] & evt_resolve[l] & evt_bad[l]) begin
        copy_push[l] = 1'b1;
        copy_word[l*COPY_W+:COPY_W] = {
          evt_entry[l*ENTRY_W+:ENTRY_W], e_slot, next_row[e_slot][ROW_IDX_W-1:0], ~row_ok
        };
        if (row_ok) begin
          next_row[e_slot] = next_row[e_slot] + 5'd1;
        end
      end
      if (evt_valid[l] & evt_resolve[l] &
          ((st[e_slot] == SLOT_ACCUM) | (st[e_slot] == SLOT_WAIT))) begin
        if (evt_bad[l]) begin
          sus_add[e_slot] = sus_add[e_slot] + 7'd1;
        end else begin
          in_add[e_slot] = in_add[e_slot] + 7'd1;
        end
      end
    end
  end

  genvar gl;
  generate
    for (gl = 0; gl < LINES; gl = gl + 1) begin : g_copy
      wire full;
      wire [3:0] count;
      wire unused_queue = ^{full, count};

      hfh_fifo #(
          .WIDTH(COPY_W),
          .DEPTH(8)
      ) u_copy_queue (
          .clk      (clk),
          .rst_n    (rst_n),
          .clear    (clear),
          .push     (copy_push[gl] & ~full),
          .push_data(copy_word[gl*COPY_W+:COPY_W]),
          .full     (full),
          .pop      (copy_valid[gl] & copy_ready[gl]),
          .pop_data (copy_data[gl*COPY_W+:COPY_W]),
          .empty    (cq_empty[gl]),
          .count    (count)
      );
      assign copy_valid[gl] = ~cq_empty[gl];
    end
  endgenerate

  // POSITION AND ROW TABLES
  hfh_syn_table u_table (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (clear),
      .slot_accum     (slot_accum),
      .slot_open      (slot_open),
      .slot_used      (slot_used),
      .slot_take      (slot_take),
      .slot_release   (slot_release),
      .add_valid      (add_valid),
      .add_slot       (add_slot),
      .add_pos        (add_pos),
      .drop_valid     (drop_valid),
      .drop_slot      (drop_slot),
      .drop_pos       (drop_pos),
      .evt_valid      (evt_valid),
      .evt_slot       (evt_slot),
      .evt_pos        (evt_pos),
      .evt_resolve    (evt_resolve),
      .evt_bad        (evt_bad),
      .copy_push      (copy_push),
      .copy_word      (copy_word),
      .row_done_valid (row_done_valid),
      .row_done_row   (row_done_row),
      .row_done_stored(row_done_stored),
      .row_done_usable(row_done_usable),
      .pos_state      (pos_state),
      .pos_skip       (syn_fix_skip),
      .pos_arriving   (table_arriving),
      .row_pos        (table_row_pos),
      .row_pending    (table_row_pending),
      .row_stored     (table_row_stored),
      .row_usable     (table_row_usable)
  );

  // SLOT DECISIONS
  reg [HFH_SLOTS-1:0] freeze;
  reg [HFH_SLOTS-1:0] complete;
  reg [HFH_SLOTS-1:0] close_now;
  reg [HFH_SLOTS-1:0] decodable;
  reg [HFH_SLOTS-1:0] rows_settled;
  reg [HFH_SLOTS-1:0] clear_hit;
  reg all_data_in;
  reg [POSITIONS-1:0] data_missing;
  reg [KN_W:0] received;
  reg [KN_W:0] in_next;
  reg [HFH_EV_CNT_W-1:0] complete_count;
  reg [CHANNELS-1:0] busy_channels;

  // The freeze counts the positions that come in this cycle, to save a cycle on the
  // fast path.
  always @* begin : slot_decisions
    integer p;
    integer s;
    complete_count = {HFH_EV_CNT_W{1'b0}};
    busy_channels  = {CHANNELS{1'b0}};
    for (s = 0; s < HFH_SLOTS; s = s + 1) begin
      busy_channels = busy_channels | ({{(CHANNELS - 1) {1'b0}}, slot_busy[s]} << channel[s]);
      for (p = 0; p < POSITIONS; p = p + 1) begin
        data_missing[p] = (p < code_k[s]) & (pstate[s][p*STATE_W+:STATE_W] != POS_IN) &
            ~new_in[s][p];
      end
      all_data_in = ~|data_missing;
      received = {1'b0, in_count[s]} + {1'b0, sus_count[s]};
      in_next = {1'b0, in_count[s]} + {1'b0, in_add[s]};
      freeze[s] = (st[s] == SLOT_ACCUM) & (in_next >= {1'b0, code_k[s]});
      complete[s] = all_data_in;
      close_now[s] = (st[s] == SLOT_ACCUM) & ~freeze[s] &
          ((timer[s] == 24'd0) | (settling[s] & (settle[s] == 16'd0)));
      decodable[s] = (received >= {1'b0, code_k[s]});
      rows_settled[s] = (row_pending[s] == {ROWS{1'b0}});
      clear_hit[s] = chan_clear_valid & (channel[s] == chan_clear_channel);
      if (~clear_hit[s] & freeze[s] & complete[s]) begin
        complete_count = complete_count + 3'd1;
      end
    end
  end

  // JOB RECORD
  // One waiting slot per cycle, lowest first, once its rows are stored or dropped.
  reg job_found;
  reg [SLOT_W-1:0] job_slot;
  reg [POSITIONS-1:0] job_erase;
  reg [POSITIONS-1:0] job_suspect;
  reg [POSITIONS-1:0] job_rebuild;
  reg [POSITIONS-1:0] row_mask;
  reg [STATE_W-1:0] ps;

  always @* begin : job_masks
    integer p;
    integer r;
    integer s;
    job_found = 1'b0;
    job_slot  = {SLOT_W{1'b0}};
    for (s = HFH_SLOTS - 1; s >= 0; s = s - 1) begin
      if ((st[s] == SLOT_WAIT) & rows_settled[s] & ~clear_hit[s]) begin
        job_found = 1'b1;
        job_slot  = s[SLOT_W-1:0];
      end
    end
    row_mask = {POSITIONS{1'b0}};
    for (r = 0; r < ROWS; r = r + 1) begin
      row_mask = row_mask | ({{(POSITIONS - 1) {1'b0}}, row_usable[job_slot][r]} <<
          row_pos[job_slot][r*POS_W+:POS_W]);
    end
    for (p = 0; p < POSITIONS; p = p + 1) begin
      ps = pstate[job_slot][p*STATE_W+:STATE_W];
      job_erase[p] = (p < code_n[job_slot]) & (ps != POS_IN) &
          ~(slow[job_slot] & (ps == POS_SUSPECT));
      job_suspect[p] = (p < code_n[job_slot]) & (ps == POS_SUSPECT);
      job_rebuild[p] = (p < code_k[job_slot]) & ~skip[job_slot][p] &
          ((ps == POS_EMPTY) | ((ps == POS_SUSPECT) & row_mask[p]));
    end
  end

  // ONE REPORT PER CYCLE
  reg fin_found;
  reg [SLOT_W-1:0] fin_slot;
  reg fail_found;
  reg [SLOT_W-1:0] fail_slot;

  always @* begin : one_report
    integer s;
    fin_found = 1'b0;
    fin_slot = {SLOT_W{1'b0}};
    fail_found = 1'b0;
    fail_slot = {SLOT_W{1'b0}};
    drain_found = 1'b0;
    drain_slot = {SLOT_W{1'b0}};
    for (s = HFH_SLOTS - 1; s >= 0; s = s - 1) begin
      if (fin_due[s]) begin
        fin_found = 1'b1;
        fin_slot  = s[SLOT_W-1:0];
      end
      if (fail_due[s]) begin
        fail_found = 1'b1;
        fail_slot  = s[SLOT_W-1:0];
      end
      if ((st[s] == SLOT_DRAIN) & rows_settled[s] & ~fin_due[s] & ~fail_due[s]) begin
        drain_found = 1'b1;
        drain_slot  = s[SLOT_W-1:0];
      end
    end
  end

  // STATE
  always @(posedge clk or negedge rst_n) begin : slot_regs
    integer s;
    if (!rst_n) begin
      for (s = 0; s < HFH_SLOTS; s = s + 1) begin
        st[s] <= SLOT_FREE;
        channel[s] <= {HFH_CH_W{1'b0}};
        block[s] <= {BLK_W{1'b0}};
        code_k[s] <= {KN_W{1'b0}};
        code_n[s] <= {KN_W{1'b0}};
        root_b[s] <= 8'd0;
        in_count[s] <= {KN_W{1'b0}};
        sus_count[s] <= {KN_W{1'b0}};
        rows_used[s] <= {(ROW_IDX_W + 1) {1'b0}};
        timer[s] <= 24'd0;
        settle[s] <= 16'd0;
        drain_row[s] <= {(ROW_IDX_W + 1) {1'b0}};
        epoch[s] <= {EPOCH_W{1'b0}};
      end
      settling <= {HFH_SLOTS{1'b0}};
      slow <= {HFH_SLOTS{1'b0}};
      cleared <= {HFH_SLOTS{1'b0}};
      fin_due <= {HFH_SLOTS{1'b0}};
      fail_due <= {HFH_SLOTS{1'b0}};
      slot_busy <= {HFH_SLOTS{1'b0}};
      slot_accum <= {HFH_SLOTS{1'b0}};
      syn_job_valid <= 1'b0;
      syn_job_slot <= {SLOT_W{1'b0}};
      syn_job_data <= {HFH_FEC_JOB_W{1'b0}};
      syn_fail_valid <= 1'b0;
      syn_fail_channel <= {HFH_CH_W{1'b0}};
      fin_valid <= 1'b0;
      fin_channel <= {HFH_CH_W{1'b0}};
      fin_block <= {BLK_W{1'b0}};
      sus_free_valid <= 1'b0;
      sus_free_row <= {HFH_SUS_ROW_W{1'b0}};
      fec_busy <= {CHANNELS{1'b0}};
      ev_complete <= {HFH_EV_CNT_W{1'b0}};
      ev_fast <= 1'b0;
      ev_slow <= 1'b0;
    end else if (clear) begin
      for (s = 0; s < HFH_SLOTS; s = s + 1) begin
        st[s] <= SLOT_FREE;
        epoch[s] <= {EPOCH_W{1'b0}};
        in_count[s] <= {KN_W{1'b0}};
        sus_count[s] <= {KN_W{1'b0}};
        rows_used[s] <= {(ROW_IDX_W + 1) {1'b0}};
      end
      settling <= {HFH_SLOTS{1'b0}};
      cleared <= {HFH_SLOTS{1'b0}};
      fin_due <= {HFH_SLOTS{1'b0}};
      fail_due <= {HFH_SLOTS{1'b0}};
      slot_busy <= {HFH_SLOTS{1'b0}};
      slot_accum <= {HFH_SLOTS{1'b0}};
      syn_job_valid <= 1'b0;
      syn_fail_valid <= 1'b0;
      fin_valid <= 1'b0;
      sus_free_valid <= 1'b0;
      fec_busy <= {CHANNELS{1'b0}};
      ev_complete <= {HFH_EV_CNT_W{1'b0}};
      ev_fast <= 1'b0;
      ev_slow <= 1'b0;
    end else begin

      // Counts
      for (s = 0; s < HFH_SLOTS; s = s + 1) begin
        in_count[s]  <= in_count[s] + in_add[s];
        sus_count[s] <= sus_count[s] + sus_add[s];
        rows_used[s] <= next_row[s];
      end

      // Timers
      for (s = 0; s < HFH_SLOTS; s = s + 1) begin
        if (st[s] == SLOT_ACCUM) begin
          if (timer[s] != 24'd0) begin
            timer[s] <= timer[s] - 24'd1;
          end
          if (settling[s] & (settle[s] != 16'd0)) begin
            settle[s] <= settle[s] - 16'd1;
          end
          if (rblk_valid & ~settling[s] & (channel[s] == rblk_channel) & later(
                  rblk_block, block[s]
              )) begin
            settling[s] <= 1'b1;
            settle[s]   <= csr_fec_settle;
          end
        end
      end

      // Freeze, close and finish
      for (s = 0; s < HFH_SLOTS; s = s + 1) begin
        if (clear_hit[s]) begin
          cleared[s]  <= 1'b1;
          fin_due[s]  <= 1'b0;
          fail_due[s] <= 1'b0;
          if ((st[s] == SLOT_ACCUM) | (st[s] == SLOT_WAIT)) begin
            st[s] <= SLOT_DRAIN;
            slot_accum[s] <= 1'b0;
            drain_row[s] <= {(ROW_IDX_W + 1) {1'b0}};
          end
        end else if (freeze[s]) begin
          slot_accum[s] <= 1'b0;
          if (complete[s]) begin
            st[s] <= SLOT_DRAIN;
            fin_due[s] <= 1'b1;
            drain_row[s] <= {(ROW_IDX_W + 1) {1'b0}};
          end else begin
            st[s]   <= SLOT_WAIT;
            slow[s] <= 1'b0;
          end
        end else if (close_now[s]) begin
          slot_accum[s] <= 1'b0;
          if (decodable[s]) begin
            st[s]   <= SLOT_WAIT;
            slow[s] <= 1'b1;
          end else begin
            st[s] <= SLOT_DRAIN;
            fin_due[s] <= 1'b1;
            fail_due[s] <= 1'b1;
            drain_row[s] <= {(ROW_IDX_W + 1) {1'b0}};
          end
        end else if ((st[s] == SLOT_JOB) & fix_slot_done_valid &
                     (fix_slot_done_slot == s[SLOT_W-1:0])) begin
          st[s] <= SLOT_DRAIN;
          fin_due[s] <= ~cleared[s];
          drain_row[s] <= {(ROW_IDX_W + 1) {1'b0}};
        end
      end
      ev_complete <= complete_count;

      // Job
      syn_job_valid <= job_found;
      ev_fast <= job_found & ~slow[job_slot];
      ev_slow <= job_found & slow[job_slot];
      if (job_found) begin
        st[job_slot] <= SLOT_JOB;
        syn_job_slot <= job_slot;
        syn_job_data <= {HFH_FEC_JOB_W{1'b0}};
        syn_job_data[HFH_JOB_CHANNEL+:HFH_CH_W] <= channel[job_slot];
        syn_job_data[HFH_JOB_BLOCK+:BLK_W] <= block[job_slot];
        syn_job_data[HFH_JOB_N+:KN_W] <= code_n[job_slot];
        syn_job_data[HFH_JOB_K+:KN_W] <= code_k[job_slot];
        syn_job_data[HFH_JOB_B+:8] <= root_b[job_slot];
        syn_job_data[HFH_JOB_SLOW] <= slow[job_slot];
        syn_job_data[HFH_JOB_ERASE+:POSITIONS] <= job_erase;
        syn_job_data[HFH_JOB_SUSPECT+:POSITIONS] <= job_suspect;
        syn_job_data[HFH_JOB_REBUILD+:POSITIONS] <= job_rebuild;
        syn_job_data[HFH_JOB_SUS_POS+:ROWS*POS_W] <= row_pos[job_slot];
        syn_job_data[HFH_JOB_SUS_USED+:ROWS] <= row_usable[job_slot];
      end

      // Reports of finished and failed blocks
      fin_valid   <= fin_found;
      fin_channel <= channel[fin_slot];
      fin_block   <= block[fin_slot];
      if (fin_found) begin
        fin_due[fin_slot] <= 1'b0;
      end
      syn_fail_valid   <= fail_found;
      syn_fail_channel <= channel[fail_slot];
      if (fail_found) begin
        fail_due[fail_slot] <= 1'b0;
      end

      // Drain: return stored rows one per cycle, then free the slot
      sus_free_valid <= 1'b0;
      if (drain_found) begin
        if (drain_row[drain_slot] == ROWS) begin
          st[drain_slot] <= SLOT_FREE;
          slot_busy[drain_slot] <= 1'b0;
          epoch[drain_slot] <= epoch[drain_slot] + 4'd1;
        end else begin
          drain_row[drain_slot] <= drain_row[drain_slot] + 5'd1;
          sus_free_valid <= row_stored[drain_slot][drain_row[drain_slot][ROW_IDX_W-1:0]];
          sus_free_row <= {drain_slot, drain_row[drain_slot][ROW_IDX_W-1:0]};
        end
      end

      // Take
      if (take_valid) begin
        st[take_slot] <= SLOT_ACCUM;
        slot_busy[take_slot] <= 1'b1;
        slot_accum[take_slot] <= 1'b1;
        channel[take_slot] <= take_channel;
        block[take_slot] <= take_block;
        code_k[take_slot] <= take_k;
        code_n[take_slot] <= take_n;
        root_b[take_slot] <= take_b;
        in_count[take_slot] <= {KN_W{1'b0}};
        sus_count[take_slot] <= {KN_W{1'b0}};
        rows_used[take_slot] <= {(ROW_IDX_W + 1) {1'b0}};
        timer[take_slot] <= csr_block_timeout;
        settling[take_slot] <= 1'b0;
        slow[take_slot] <= 1'b0;
        cleared[take_slot] <= 1'b0;
      end

      fec_busy <= busy_channels;
    end
  end

endmodule
