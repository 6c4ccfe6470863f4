// Slot jobs, position starts and word issue of the correction datapath.

module hfh_fix_sched (
    clk,
    rst_n,
    clear,
    arb_chan_clear_valid,
    arb_chan_clear_channel,
    syn_job_valid,
    syn_job_slot,
    syn_job_data,
    syn_fix_skip,
    fix_slot_done_valid,
    fix_slot_done_slot,
    era_fix_wgt_valid,
    era_fix_wgt_slot,
    era_fix_wgt_pos,
    era_fix_wgt_data,
    era_fix_done_valid,
    era_fix_done_slot,
    kes_fix_done_valid,
    kes_fix_done_slot,
    fix_syn_rd_valid,
    fix_syn_rd_slot,
    fix_syn_rd_word,
    sus_rd_valid,
    sus_rd_ready,
    sus_rd_row,
    sus_rd_word,
    sus_rsp_valid,
    sus_rsp_data,
    iss_valid,
    iss_slot,
    iss_pos,
    iss_word,
    iss_buf,
    iss_wgt,
    iss_sus_en,
    iss_sus_bytes,
    iss_pair_en,
    iss_pair_ok,
    rec_push_valid,
    rec_push_slot,
    rec_push_buf,
    buf_free_valid,
    buf_free_slot,
    buf_free_buf,
    slot_job_valid,
    slot_abandon,
    slot_slow,
    slot_channel,
    miss_valid,
    miss_channel,
    fix_kes_abandon_valid,
    fix_kes_abandon_slot
);

  `include "hfh_defs.vh"
  `include "hfh_fec_defs.vh"

  localparam SLOTS = HFH_SLOTS;
  localparam POSITIONS = HFH_FEC_POSITIONS;
  localparam POS_W = HFH_FEC_POS_W;
  localparam WORD_W = HFH_SYN_WORD_IDX_W;
  localparam LAST_WORD = HFH_FEC_TRAILER_WORD;
  localparam SUS_N = HFH_FEC_SUS_PER_SLOT;
  localparam SUS_IDX_W = HFH_FEC_SUS_IDX_W;
  localparam SUS_W = HFH_HOLD_WORD_W;
  localparam WGT_W = HFH_FEC_WGT_W;
  localparam TERMS = HFH_SYN_PER_COL;

  localparam COUNT_W = 7;

  input wire clk;
  input wire rst_n;
  input wire clear;

  input wire arb_chan_clear_valid;
  input wire [HFH_CH_W-1:0] arb_chan_clear_channel;

  input wire syn_job_valid;
  input wire [HFH_SLOT_W-1:0] syn_job_slot;
  input wire [HFH_FEC_JOB_W-1:0] syn_job_data;
  input wire [SLOTS*POSITIONS-1:0] syn_fix_skip;
  output reg fix_slot_done_valid;
  output reg [HFH_SLOT_W-1:0] fix_slot_done_slot;

  input wire era_fix_wgt_valid;
  input wire [HFH_SLOT_W-1:0] era_fix_wgt_slot;
  input wire [POS_W-1:0] era_fix_wgt_pos;
  input wire [WGT_W-1:0] era_fix_wgt_data;
  input wire era_fix_done_valid;
  input wire [HFH_SLOT_W-1:0] era_fix_done_slot;
  input wire kes_fix_done_valid;
  input wire [HFH_SLOT_W-1:0] kes_fix_done_slot;

  output wire fix_syn_rd_valid;
  output wire [HFH_SLOT_W-1:0] fix_syn_rd_slot;
  output wire [WORD_W-1:0] fix_syn_rd_word;

  output wire sus_rd_valid;
  input wire sus_rd_ready;
  output wire [HFH_SUS_ROW_W-1:0] sus_rd_row;
  output wire [HFH_SUS_WORD_IDX_W-1:0] sus_rd_word;
  input wire sus_rsp_valid;
  input wire [SUS_W-1:0] sus_rsp_data;

  // Issued word, aligned with the syndrome read data
  output wire iss_valid;
  output wire [HFH_SLOT_W-1:0] iss_slot;
  output wire [POS_W-1:0] iss_pos;
  output wire [WORD_W-1:0] iss_word;
  output wire iss_buf;
  output wire [WGT_W-1:0] iss_wgt;
  output wire iss_sus_en;
  output wire [HFH_DATA_W-1:0] iss_sus_bytes;
  output wire iss_pair_en;
  output wire [TERMS-2:0] iss_pair_ok;

  input wire rec_push_valid;
  input wire [HFH_SLOT_W-1:0] rec_push_slot;
  input wire rec_push_buf;
  input wire buf_free_valid;
  input wire [HFH_SLOT_W-1:0] buf_free_slot;
  input wire buf_free_buf;

  output reg [SLOTS-1:0] slot_job_valid;
  output reg [SLOTS-1:0] slot_abandon;
  output reg [SLOTS-1:0] slot_slow;
  output wire [SLOTS*HFH_CH_W-1:0] slot_channel;

  // A fast-path position never got weights
  output reg miss_valid;
  output reg [HFH_CH_W-1:0] miss_channel;

  // A slow job is abandoned before its decode finished
  output reg fix_kes_abandon_valid;
  output reg [HFH_SLOT_W-1:0] fix_kes_abandon_slot;

  // SLOT STATE
  reg [HFH_CH_W-1:0] job_channel[0:SLOTS-1];
  reg [POSITIONS-1:0] job_erase[0:SLOTS-1];
  reg [POSITIONS-1:0] job_suspect[0:SLOTS-1];
  reg [POSITIONS-1:0] job_remain[0:SLOTS-1];  // positions not yet started or skipped
  reg [SUS_N*POS_W-1:0] job_sus_pos[0:SLOTS-1];
  reg [SUS_N-1:0] job_sus_used[0:SLOTS-1];
  reg [4:0] job_erase_count[0:SLOTS-1];  // e of the slow path
  reg [POSITIONS-1:0] wgt_have[0:SLOTS-1];
  reg [SLOTS-1:0] wgt_done;  // era sent every weight
  reg [SLOTS-1:0] kes_done;
  reg [SLOTS-1:0] started;  // the job has issued a word
  reg [SLOTS-1:0] older[0:SLOTS-1];  // older[s][t]: job s arrived before job t

  // Position in progress per slot
  reg [SLOTS-1:0] pos_valid;
  reg [SLOTS-1:0] pos_loaded;  // weights, rank and row are in
  reg [POS_W-1:0] pos_num[0:SLOTS-1];
  reg [WORD_W-1:0] pos_word[0:SLOTS-1];
  reg [SLOTS-1:0] pos_buf;
  reg [SLOTS-1:0] pos_sus;
  reg [SLOTS-1:0] pos_lost;  // slow path, rebuilt from the erasure values
  reg [SLOTS-1:0] pos_gen;  // toggles at every start, tags the read-ahead
  reg [SUS_IDX_W-1:0] pos_row[0:SLOTS-1];
  reg [3:0] pos_rank[0:SLOTS-1];
  reg [WGT_W-1:0] pos_wgt[0:SLOTS-1];
  reg [1:0] buf_busy[0:SLOTS-1];
  reg [1:0] buf_queued[0:SLOTS-1];

  function automatic [HFH_SLOT_W-1:0] lowest_slot;
    input [SLOTS-1:0] mask;
    integer s;
    begin
      lowest_slot = {HFH_SLOT_W{1'b0}};
      for (s = SLOTS - 1; s >= 0; s = s - 1) begin
        if (mask[s]) lowest_slot = s[HFH_SLOT_W-1:0];
      end
    end
  endfunction

  genvar g;
  generate
    for (g = 0; g < SLOTS; g = g + 1) begin : g_channel
      assign slot_channel[g*HFH_CH_W+:HFH_CH_W] = job_channel[g];
    end
  endgenerate

  // LOWEST REMAINING POSITION
  reg [POSITIONS-1:0] lowest     [0:SLOTS-1];
  reg [    SLOTS-1:0] cand_skip;
  reg [    SLOTS-1:0] cand_miss;
  reg [    SLOTS-1:0] cand_ready;
  reg [    SLOTS-1:0] cand_new;
  reg [    POS_W-1:0] cand_pos   [0:SLOTS-1];
  reg [POSITIONS-1:0] below;

  always @* begin : lowest_remaining
    integer s;
    integer p;
    for (s = 0; s < SLOTS; s = s + 1) begin
      // Prefix OR in log2(POSITIONS) levels
      below = {job_remain[s][POSITIONS-2:0], 1'b0};
      for (p = 1; p < POSITIONS; p = p * 2) below = below | (below << p);
      lowest[s]   = job_remain[s] & ~below;
      cand_pos[s] = {POS_W{1'b0}};
      for (p = 0; p < POSITIONS; p = p + 1) begin
        if (lowest[s][p]) cand_pos[s] = cand_pos[s] | p[POS_W-1:0];
      end
      cand_skip[s] = slot_job_valid[s] && !slot_abandon[s] && !pos_valid[s] &&
          |(lowest[s] & syn_fix_skip[s*POSITIONS+:POSITIONS]);
      cand_miss[s] = slot_job_valid[s] && !slot_abandon[s] && !pos_valid[s] && !slot_slow[s] &&
          !cand_skip[s] && wgt_done[s] && (lowest[s] != 0) && !(|(lowest[s] & wgt_have[s]));
      cand_ready[s] = slot_job_valid[s] && !slot_abandon[s] && !pos_valid[s] && !cand_skip[s] &&
          (lowest[s] != 0) && (buf_busy[s] != 2'b11) &&
          (slot_slow[s] ? kes_done[s] : |(lowest[s] & wgt_have[s]));
      cand_new[s] = cand_ready[s] && !started[s];
    end
  end

  // START SELECTION
  // One start per cycle, because starts share the weight read port. Jobs that have not
  // produced a word yet go first.
  wire                  start_valid;
  wire [HFH_SLOT_W-1:0] start_slot;

  assign start_valid = |cand_ready;
  assign start_slot  = (|cand_new) ? lowest_slot(cand_new) : lowest_slot(cand_ready);

  // WEIGHT STORE AND LOAD STAGE
  wire                  wgt_we;
  wire                  load_valid;
  wire [HFH_SLOT_W-1:0] load_slot;
  wire [     WGT_W-1:0] wgt_rdata;
  wire [           3:0] load_rank;
  wire [ SUS_IDX_W-1:0] load_row;

  assign wgt_we = era_fix_wgt_valid && slot_job_valid[era_fix_wgt_slot] &&
      !slot_abandon[era_fix_wgt_slot];

  hfh_fix_load u_load (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (clear),
      .wgt_we       (wgt_we),
      .wgt_slot     (era_fix_wgt_slot),
      .wgt_pos      (era_fix_wgt_pos),
      .wgt_data     (era_fix_wgt_data),
      .start_valid  (start_valid),
      .start_slot   (start_slot),
      .start_pos    (cand_pos[start_slot]),
      .load_valid   (load_valid),
      .load_slot    (load_slot),
      .load_erase   (job_erase[load_slot]),
      .load_sus_pos (job_sus_pos[load_slot]),
      .load_sus_used(job_sus_used[load_slot]),
      .load_wgt     (wgt_rdata),
      .load_rank    (load_rank),
      .load_row     (load_row)
  );

  // WEIGHT BYPASS
  // Weights for the lowest remaining position of a waiting fast slot start it in the cycle
  // they arrive, which saves the weight store round trip on the first-word budget. A
  // suspect position still starts through the store, because its row is found there.
  reg [SLOTS-1:0] bypass;
  reg             bypass_any;

  always @* begin : weight_bypass
    integer s;
    bypass_any = 1'b0;
    for (s = 0; s < SLOTS; s = s + 1) begin
      bypass[s] = wgt_we && (era_fix_wgt_slot == s[HFH_SLOT_W-1:0]) && !pos_valid[s] &&
          !slot_slow[s] && !cand_skip[s] && lowest[s][era_fix_wgt_pos] &&
          !(|(lowest[s] & job_suspect[s])) && (buf_busy[s] != 2'b11);
      bypass_any = bypass_any | bypass[s];
    end
  end

  // CURRENT SLOT
  // The slot that owns the datapath. A job that has not produced a word takes it at
  // once, the slot in progress keeps it to the end of its packet, and otherwise the
  // oldest slot with a position goes.
  reg                  cur_valid;
  reg [HFH_SLOT_W-1:0] cur_slot;
  reg                  next_valid;
  reg [HFH_SLOT_W-1:0] next_slot;
  reg [     SLOTS-1:0] runnable;
  reg                  any_older;

  always @* begin : current_slot
    integer s;
    integer t;
    for (s = 0; s < SLOTS; s = s + 1) runnable[s] = pos_valid[s] && !slot_abandon[s];
    next_valid = 1'b0;
    next_slot  = cur_slot;
    for (s = SLOTS - 1; s >= 0; s = s - 1) begin
      any_older = 1'b0;
      for (t = 0; t < SLOTS; t = t + 1) any_older = any_older | (runnable[t] && older[t][s]);
      if (runnable[s] && !any_older) begin
        next_valid = 1'b1;
        next_slot  = s[HFH_SLOT_W-1:0];
      end
    end
    if (cur_valid && runnable[cur_slot]) begin
      next_valid = 1'b1;
      next_slot  = cur_slot;
    end
    for (s = SLOTS - 1; s >= 0; s = s - 1) begin
      if (runnable[s] && !started[s]) begin
        next_valid = 1'b1;
        next_slot  = s[HFH_SLOT_W-1:0];
      end
    end
    if (bypass_any && !started[era_fix_wgt_slot]) begin
      next_valid = 1'b1;
      next_slot  = era_fix_wgt_slot;
    end
  end

  // SUSPECT READ-AHEAD
  wire                  ahead_target;
  wire [HFH_SLOT_W-1:0] ahead_slot;
  wire                  ahead_ready;
  wire [     SUS_W-1:0] queue_head;
  wire                  queue_pop;
  wire                  sus_busy;

  assign ahead_target = cur_valid && pos_valid[cur_slot] && pos_sus[cur_slot] &&
      !slot_abandon[cur_slot];

  hfh_fix_ahead u_ahead (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (clear),
      .target_valid   (ahead_target),
      .target_slot    (cur_slot),
      .target_gen     (pos_gen[cur_slot]),
      .target_sus_word(pos_word[cur_slot][WORD_W-1:2]),
      .ahead_slot     (ahead_slot),
      .ahead_row      (pos_row[ahead_slot]),
      .sus_rd_valid   (sus_rd_valid),
      .sus_rd_ready   (sus_rd_ready),
      .sus_rd_row     (sus_rd_row),
      .sus_rd_word    (sus_rd_word),
      .sus_rsp_valid  (sus_rsp_valid),
      .sus_rsp_data   (sus_rsp_data),
      .ahead_ready    (ahead_ready),
      .ahead_head     (queue_head),
      .ahead_pop      (queue_pop),
      .ahead_busy     (sus_busy)
  );

  // ISSUE
  // A new block's first weights are issued in the cycle they arrive, ahead of the slot in
  // progress, whose next word waits one cycle. This takes a cycle off the first-word
  // budget of every block that freezes while another is being rebuilt. The syndrome read
  // for them is claimed from a few flops, before the start conditions are known, to keep
  // the read address short. A claimed read whose start does not happen is dropped, and the
  // slot in progress loses that cycle.
  wire                  direct_read;
  wire                  direct;
  wire                  issue_cur;
  wire                  issue;
  wire [HFH_SLOT_W-1:0] issue_slot;
  wire [    WORD_W-1:0] cur_word;
  wire                  cur_last;
  wire [     WGT_W-1:0] unit_wgt;
  reg  [     TERMS-2:0] pair_ok;

  assign direct_read = wgt_we && !started[era_fix_wgt_slot] && !pos_valid[era_fix_wgt_slot];
  assign direct = bypass_any && !started[era_fix_wgt_slot];
  assign cur_word = pos_word[cur_slot];
  assign cur_last = cur_word == LAST_WORD[WORD_W-1:0];
  assign issue_cur = cur_valid && pos_valid[cur_slot] && pos_loaded[cur_slot] &&
      !slot_abandon[cur_slot] && (!pos_sus[cur_slot] || ahead_ready) && !direct_read;
  assign issue = issue_cur || direct;
  assign issue_slot = direct ? era_fix_wgt_slot : cur_slot;
  assign queue_pop = issue_cur && pos_sus[cur_slot] && ((cur_word[1:0] == 2'd3) || cur_last);
  assign unit_wgt = {{(WGT_W - 8) {1'b0}}, 8'd1} << {pos_rank[cur_slot], 3'd0};

  always @* begin : pair_starts
    integer t;
    for (t = 0; t < TERMS - 1; t = t + 1) begin
      pair_ok[t] = (t >= job_erase_count[cur_slot]) && (t[0] == job_erase_count[cur_slot][0]);
    end
  end

  assign fix_syn_rd_valid = issue_cur || direct_read;
  assign fix_syn_rd_slot  = direct_read ? era_fix_wgt_slot : cur_slot;
  assign fix_syn_rd_word  = direct_read ? {WORD_W{1'b0}} : cur_word;

  // Word of this cycle
  wire [ POS_W-1:0] word_pos;
  wire [WORD_W-1:0] word_index;
  wire              word_buf;
  wire [ WGT_W-1:0] word_wgt;
  wire              word_sus_en;
  wire              word_pair_en;
  wire [ SLOTS-1:0] in_flight;

  assign word_pos = direct ? era_fix_wgt_pos : pos_num[cur_slot];
  assign word_index = direct ? {WORD_W{1'b0}} : cur_word;
  assign word_buf = direct ? buf_busy[era_fix_wgt_slot][0] : pos_buf[cur_slot];
  assign word_wgt = direct ? era_fix_wgt_data :
      (slot_slow[cur_slot] ? (pos_lost[cur_slot] ? unit_wgt : {WGT_W{1'b0}}) : pos_wgt[cur_slot]);
  assign word_sus_en = !direct && pos_sus[cur_slot];
  assign word_pair_en = !direct && slot_slow[cur_slot] && pos_sus[cur_slot];

  hfh_fix_flight u_flight (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (clear),
      .word_valid    (issue),
      .word_slot     (issue_slot),
      .word_pos      (word_pos),
      .word_index    (word_index),
      .word_buf      (word_buf),
      .word_wgt      (word_wgt),
      .word_sus_en   (word_sus_en),
      .word_sus_bytes(queue_head[cur_word[1:0]*HFH_DATA_W+:HFH_DATA_W]),
      .word_pair_en  (word_pair_en),
      .word_pair_ok  (pair_ok),
      .iss_valid     (iss_valid),
      .iss_slot      (iss_slot),
      .iss_pos       (iss_pos),
      .iss_word      (iss_word),
      .iss_buf       (iss_buf),
      .iss_wgt       (iss_wgt),
      .iss_sus_en    (iss_sus_en),
      .iss_sus_bytes (iss_sus_bytes),
      .iss_pair_en   (iss_pair_en),
      .iss_pair_ok   (iss_pair_ok),
      .in_flight     (in_flight)
  );

  // SLOT DONE
  // A job ends when every position is done, its buffers are free, none of its words or
  // suspect reads is in flight and its weights or decode have arrived. An abandoned job
  // waits for them too, so that no late weight or syndrome write reaches a reused slot.
  reg  [     SLOTS-1:0] finish;
  wire                  finish_any;
  wire [HFH_SLOT_W-1:0] finish_slot;

  always @* begin : slot_done
    integer s;
    for (s = 0; s < SLOTS; s = s + 1) begin
      finish[s] = slot_job_valid[s] && (job_remain[s] == 0) && !pos_valid[s] &&
          (buf_busy[s] == 2'b00) && !in_flight[s] && !(sus_busy && (ahead_slot == s[HFH_SLOT_W-1:0])) &&
          (slot_slow[s] ? kes_done[s] : wgt_done[s]);
    end
  end

  assign finish_any  = |finish;
  assign finish_slot = lowest_slot(finish);

  // SLOT REGISTERS
  wire                  miss_any;
  wire [HFH_SLOT_W-1:0] miss_slot;
  wire [           4:0] job_popcount;
  wire [   COUNT_W-1:0] job_popcount_full;
  wire                  abandon_any;
  wire [HFH_SLOT_W-1:0] abandon_slot;
  reg  [     SLOTS-1:0] abandon_pend;  // hfh_kes still has to hear of the abandon

  assign miss_any = |cand_miss;
  assign miss_slot = lowest_slot(cand_miss);
  assign abandon_any = |abandon_pend;
  assign abandon_slot = lowest_slot(abandon_pend);
  assign job_popcount = job_popcount_full[4:0];

  hfh_fix_count u_erased (
      .count_mask(syn_job_data[HFH_JOB_ERASE+:POSITIONS]),
      .count_ones(job_popcount_full)
  );

  always @(posedge clk or negedge rst_n) begin : slot_regs
    integer s;
    integer t;
    if (!rst_n) begin
      slot_job_valid <= {SLOTS{1'b0}};
      slot_abandon <= {SLOTS{1'b0}};
      slot_slow <= {SLOTS{1'b0}};
      wgt_done <= {SLOTS{1'b0}};
      kes_done <= {SLOTS{1'b0}};
      started <= {SLOTS{1'b0}};
      pos_valid <= {SLOTS{1'b0}};
      pos_loaded <= {SLOTS{1'b0}};
      pos_buf <= {SLOTS{1'b0}};
      pos_sus <= {SLOTS{1'b0}};
      pos_lost <= {SLOTS{1'b0}};
      pos_gen <= {SLOTS{1'b0}};
      cur_valid <= 1'b0;
      cur_slot <= {HFH_SLOT_W{1'b0}};
      fix_slot_done_valid <= 1'b0;
      fix_slot_done_slot <= {HFH_SLOT_W{1'b0}};
      fix_kes_abandon_valid <= 1'b0;
      fix_kes_abandon_slot <= {HFH_SLOT_W{1'b0}};
      abandon_pend <= {SLOTS{1'b0}};
      miss_valid <= 1'b0;
      miss_channel <= {HFH_CH_W{1'b0}};
      for (s = 0; s < SLOTS; s = s + 1) begin
        job_channel[s] <= {HFH_CH_W{1'b0}};
        job_erase[s] <= {POSITIONS{1'b0}};
        job_suspect[s] <= {POSITIONS{1'b0}};
        job_remain[s] <= {POSITIONS{1'b0}};
        job_sus_pos[s] <= {SUS_N * POS_W{1'b0}};
        job_sus_used[s] <= {SUS_N{1'b0}};
        job_erase_count[s] <= 5'd0;
        wgt_have[s] <= {POSITIONS{1'b0}};
        older[s] <= {SLOTS{1'b0}};
        pos_num[s] <= {POS_W{1'b0}};
        pos_word[s] <= {WORD_W{1'b0}};
        pos_row[s] <= {SUS_IDX_W{1'b0}};
        pos_rank[s] <= 4'd0;
        buf_busy[s] <= 2'b00;
        buf_queued[s] <= 2'b00;
      end
    end else if (clear) begin
      slot_job_valid <= {SLOTS{1'b0}};
      slot_abandon <= {SLOTS{1'b0}};
      slot_slow <= {SLOTS{1'b0}};
      wgt_done <= {SLOTS{1'b0}};
      kes_done <= {SLOTS{1'b0}};
      started <= {SLOTS{1'b0}};
      pos_valid <= {SLOTS{1'b0}};
      pos_loaded <= {SLOTS{1'b0}};
      pos_buf <= {SLOTS{1'b0}};
      pos_sus <= {SLOTS{1'b0}};
      pos_lost <= {SLOTS{1'b0}};
      pos_gen <= {SLOTS{1'b0}};
      cur_valid <= 1'b0;
      cur_slot <= {HFH_SLOT_W{1'b0}};
      fix_slot_done_valid <= 1'b0;
      fix_slot_done_slot <= {HFH_SLOT_W{1'b0}};
      fix_kes_abandon_valid <= 1'b0;
      fix_kes_abandon_slot <= {HFH_SLOT_W{1'b0}};
      abandon_pend <= {SLOTS{1'b0}};
      miss_valid <= 1'b0;
      miss_channel <= {HFH_CH_W{1'b0}};
      for (s = 0; s < SLOTS; s = s + 1) begin
        job_channel[s] <= {HFH_CH_W{1'b0}};
        job_erase[s] <= {POSITIONS{1'b0}};
        job_suspect[s] <= {POSITIONS{1'b0}};
        job_remain[s] <= {POSITIONS{1'b0}};
        job_sus_pos[s] <= {SUS_N * POS_W{1'b0}};
        job_sus_used[s] <= {SUS_N{1'b0}};
        job_erase_count[s] <= 5'd0;
        wgt_have[s] <= {POSITIONS{1'b0}};
        older[s] <= {SLOTS{1'b0}};
        pos_num[s] <= {POS_W{1'b0}};
        pos_word[s] <= {WORD_W{1'b0}};
        pos_row[s] <= {SUS_IDX_W{1'b0}};
        pos_rank[s] <= 4'd0;
        buf_busy[s] <= 2'b00;
        buf_queued[s] <= 2'b00;
      end
    end else begin
      cur_valid <= next_valid;
      cur_slot <= next_slot;

      // Skipped and missing positions
      miss_valid <= miss_any;
      miss_channel <= job_channel[miss_slot];

      fix_slot_done_valid <= finish_any;
      fix_slot_done_slot <= finish_slot;

      fix_kes_abandon_valid <= abandon_any;
      fix_kes_abandon_slot <= abandon_slot;

      for (s = 0; s < SLOTS; s = s + 1) begin
        if (cand_skip[s] || (miss_any && (miss_slot == s[HFH_SLOT_W-1:0])) ||
            (start_valid && (start_slot == s[HFH_SLOT_W-1:0])) || bypass[s]) begin
          job_remain[s] <= job_remain[s] & ~lowest[s];
        end

        if (start_valid && (start_slot == s[HFH_SLOT_W-1:0])) begin
          pos_valid[s] <= 1'b1;
          pos_loaded[s] <= 1'b0;
          pos_num[s] <= cand_pos[s];
          pos_word[s] <= {WORD_W{1'b0}};
          pos_buf[s] <= buf_busy[s][0];
          pos_sus[s] <= |(lowest[s] & job_suspect[s]);
          pos_lost[s] <= |(lowest[s] & job_erase[s]);
          pos_gen[s] <= ~pos_gen[s];
          buf_busy[s][buf_busy[s][0]] <= 1'b1;
        end

        if (bypass[s]) begin
          pos_valid[s] <= 1'b1;
          pos_loaded[s] <= 1'b1;
          pos_num[s] <= era_fix_wgt_pos;
          pos_word[s] <= direct ? {{(WORD_W - 1) {1'b0}}, 1'b1} : {WORD_W{1'b0}};
          if (direct) started[s] <= 1'b1;
          pos_buf[s] <= buf_busy[s][0];
          pos_sus[s] <= 1'b0;
          pos_lost[s] <= 1'b1;
          pos_gen[s] <= ~pos_gen[s];
          pos_wgt[s] <= era_fix_wgt_data;
          buf_busy[s][buf_busy[s][0]] <= 1'b1;
        end

        if (load_valid && (load_slot == s[HFH_SLOT_W-1:0])) begin
          pos_loaded[s] <= 1'b1;
          pos_wgt[s] <= wgt_rdata;
          pos_rank[s] <= load_rank;
          pos_row[s] <= load_row;
        end

        if (issue_cur && (cur_slot == s[HFH_SLOT_W-1:0])) begin
          started[s]  <= 1'b1;
          pos_word[s] <= cur_word + 1'b1;
          if (cur_last) pos_valid[s] <= 1'b0;
        end

        // Weights and decode
        if (wgt_we && (era_fix_wgt_slot == s[HFH_SLOT_W-1:0])) wgt_have[s][era_fix_wgt_pos] <= 1'b1;
        if (era_fix_done_valid && (era_fix_done_slot == s[HFH_SLOT_W-1:0])) wgt_done[s] <= 1'b1;
        if (kes_fix_done_valid && (kes_fix_done_slot == s[HFH_SLOT_W-1:0])) kes_done[s] <= 1'b1;

        // Buffers
        if (rec_push_valid && (rec_push_slot == s[HFH_SLOT_W-1:0]))
          buf_queued[s][rec_push_buf] <= 1'b1;
        if (buf_free_valid && (buf_free_slot == s[HFH_SLOT_W-1:0])) begin
          buf_busy[s][buf_free_buf]   <= 1'b0;
          buf_queued[s][buf_free_buf] <= 1'b0;
        end
        if (slot_abandon[s] && !in_flight[s]) begin
          buf_busy[s] <= buf_queued[s] &
              ~((buf_free_valid && (buf_free_slot == s[HFH_SLOT_W-1:0])) ? (2'b01 << buf_free_buf) : 2'b00);
        end

        // Abandon on a channel reset
        if (abandon_any && (abandon_slot == s[HFH_SLOT_W-1:0])) abandon_pend[s] <= 1'b0;
        if (kes_fix_done_valid && (kes_fix_done_slot == s[HFH_SLOT_W-1:0])) begin
          abandon_pend[s] <= 1'b0;
        end
        if (arb_chan_clear_valid && slot_job_valid[s] && !slot_abandon[s] &&
            (job_channel[s] == arb_chan_clear_channel)) begin
          slot_abandon[s] <= 1'b1;
          job_remain[s]   <= {POSITIONS{1'b0}};
          pos_valid[s]    <= 1'b0;
          if (slot_slow[s] && !kes_done[s]) abandon_pend[s] <= 1'b1;
        end

        if (finish_any && (finish_slot == s[HFH_SLOT_W-1:0])) begin
          slot_job_valid[s] <= 1'b0;
          slot_abandon[s]   <= 1'b0;
        end

        // New job
        if (syn_job_valid && (syn_job_slot == s[HFH_SLOT_W-1:0])) begin
          slot_job_valid[s] <= 1'b1;
          slot_abandon[s] <= 1'b0;
          slot_slow[s] <= syn_job_data[HFH_JOB_SLOW];
          job_channel[s] <= syn_job_data[HFH_JOB_CHANNEL+:HFH_CH_W];
          job_erase[s] <= syn_job_data[HFH_JOB_ERASE+:POSITIONS];
          job_suspect[s] <= syn_job_data[HFH_JOB_SUSPECT+:POSITIONS];
          job_remain[s] <= syn_job_data[HFH_JOB_REBUILD+:POSITIONS];
          job_sus_pos[s] <= syn_job_data[HFH_JOB_SUS_POS+:SUS_N*POS_W];
          job_sus_used[s] <= syn_job_data[HFH_JOB_SUS_USED+:SUS_N];
          job_erase_count[s] <= job_popcount;
          wgt_have[s] <= {POSITIONS{1'b0}};
          wgt_done[s] <= 1'b0;
          kes_done[s] <= 1'b0;
          started[s] <= 1'b0;
          pos_valid[s] <= 1'b0;
          for (t = 0; t < SLOTS; t = t + 1) begin
            older[s][t] <= 1'b0;
            if (t != s) older[t][s] <= slot_job_valid[t];
          end
        end
      end
    end
  end

  // At most 16 positions are erased, so the count fits its register
  wire unused_sched = ^job_popcount_full[COUNT_W-1:5];

endmodule
