// Accumulation engine: one column beat per cycle into the syndrome words of the slots.

module hfh_syn_engine (
    clk,
    rst_n,
    clear,
    step_valid,
    step_take,
    step_kind,
    step_word,
    step_entry,
    step_first,
    step_last,
    step_slot,
    step_pos,
    step_powers,
    step_plen,
    step_poff,
    step_parity,
    step_epoch,
    step_remaining,
    plan_valid,
    plan_entry,
    plan_running,
    plan_complete,
    plan_room,
    plan_left,
    ring_data,
    done_valid,
    done_entry,
    done_ok,
    trailer_valid,
    trailer_entry,
    trailer_data,
    slot_accum,
    slot_epoch,
    slot_take,
    add_valid,
    add_line,
    add_slot,
    add_pos,
    fix_syn_rd_valid,
    fix_syn_rd_slot,
    fix_syn_rd_word,
    syn_fix_rd_data,
    kes_syn_rd_valid,
    kes_syn_rd_slot,
    kes_syn_rd_word,
    syn_kes_rd_data,
    kes_syn_wr_valid,
    kes_syn_wr_slot,
    kes_syn_wr_word,
    kes_syn_wr_data
);

  `include "hfh_defs.vh"

  localparam LINES = 3;
  localparam LINE_W = 2;
  localparam ENTRY_W = 3;
  localparam SLOT_W = HFH_SLOT_W;
  localparam POS_W = HFH_FEC_POS_W;
  localparam WORD_W = HFH_SYN_WORD_IDX_W;
  localparam SYN_W = HFH_SYN_WORD_W;
  localparam WORDS = HFH_SYN_WORDS;
  localparam POWERS_W = 128;
  localparam TRAILER_W = 48;
  localparam EPOCH_W = 4;
  localparam BEATS_W = 8;
  localparam ROOM_W = 9;
  localparam WORK_W = 10;
  localparam NEED_W = WORK_W + 3;
  localparam [WORK_W-1:0] DONE_STEPS = 10'd4;  // last step to its done report
  localparam [NEED_W-1:0] ROOM_MARGIN = 13'd6;  // plan age, line beat jitter, rounding
  localparam [ROOM_W-1:0] FULL_ROOM = 9'd254;  // the test passed for three copies of 187 steps
  localparam COLS = 8;
  localparam SYNDROMES = HFH_SYN_PER_COL;
  localparam STEP_KIND_W = 2;
  localparam [STEP_KIND_W-1:0] STEP_READ = 2'd0;
  localparam [STEP_KIND_W-1:0] STEP_TRAILER = 2'd2;

  input wire clk;
  input wire rst_n;
  input wire clear;

  input wire [LINES-1:0] step_valid;
  output reg [LINES-1:0] step_take;
  input wire [LINES*STEP_KIND_W-1:0] step_kind;
  input wire [LINES*WORD_W-1:0] step_word;
  input wire [LINES*ENTRY_W-1:0] step_entry;
  input wire [LINES-1:0] step_first;
  input wire [LINES-1:0] step_last;
  input wire [LINES*SLOT_W-1:0] step_slot;
  input wire [LINES*POS_W-1:0] step_pos;
  input wire [LINES*POWERS_W-1:0] step_powers;
  input wire [LINES*HFH_PLEN_W-1:0] step_plen;
  input wire [LINES*HFH_POFF_W-1:0] step_poff;
  input wire [LINES-1:0] step_parity;
  input wire [LINES*EPOCH_W-1:0] step_epoch;
  input wire [LINES*BEATS_W-1:0] step_remaining;
  input wire [LINES-1:0] plan_valid;
  input wire [LINES*ENTRY_W-1:0] plan_entry;
  input wire [LINES-1:0] plan_running;
  input wire [LINES-1:0] plan_complete;
  input wire [LINES*ROOM_W-1:0] plan_room;
  input wire [LINES*BEATS_W-1:0] plan_left;
  input wire [LINES*HFH_DATA_W-1:0] ring_data;

  output reg [LINES-1:0] done_valid;
  output wire [LINES*ENTRY_W-1:0] done_entry;
  output wire [LINES-1:0] done_ok;
  output reg [LINES-1:0] trailer_valid;
  output reg [LINES*ENTRY_W-1:0] trailer_entry;
  output reg [LINES*TRAILER_W-1:0] trailer_data;

  input wire [HFH_SLOTS-1:0] slot_accum;
  input wire [HFH_SLOTS*EPOCH_W-1:0] slot_epoch;
  input wire [HFH_SLOTS-1:0] slot_take;

  output reg add_valid;
  output reg [LINE_W-1:0] add_line;
  output reg [SLOT_W-1:0] add_slot;
  output reg [POS_W-1:0] add_pos;

  input wire fix_syn_rd_valid;
  input wire [SLOT_W-1:0] fix_syn_rd_slot;
  input wire [WORD_W-1:0] fix_syn_rd_word;
  output reg [SYN_W-1:0] syn_fix_rd_data;
  input wire kes_syn_rd_valid;
  input wire [SLOT_W-1:0] kes_syn_rd_slot;
  input wire [WORD_W-1:0] kes_syn_rd_word;
  output reg [SYN_W-1:0] syn_kes_rd_data;
  input wire kes_syn_wr_valid;
  input wire [SLOT_W-1:0] kes_syn_wr_slot;
  input wire [WORD_W-1:0] kes_syn_wr_word;
  input wire [SYN_W-1:0] kes_syn_wr_data;


  // ADMISSION
  // An add begins only when it and every running add can finish before their lines reach
  // their first beats, with the lines at 7/16 beat per cycle (above line rate) and the
  // remaining steps of the complete running adds done first. A copy still arriving is
  // served after those, so only complete adds are counted. The plan is two cycles old, so
  // a line does not begin while a first step is in stage 1 or 2. When every line with a
  // record at its cursor has the room for three adds of maximum size, the test passes
  // whatever begins, which keeps the plan's age off the common case.
  reg [LINES-1:0] admit;
  reg [LINES-1:0] admit_full;
  reg [LINES-1:0] roomy;
  reg [LINES-1:0] full_next;
  reg [LINES*ENTRY_W-1:0] admit_entry;
  reg [WORK_W-1:0] run_work;
  reg [WORK_W-1:0] line_work;
  reg [NEED_W-1:0] line_need;
  reg [ROOM_W-1:0] run_room;
  reg [LINES-1:0] admit_next;

  always @* begin : admission
    integer l;
    run_work = {WORK_W{1'b0}};
    run_room = {ROOM_W{1'b1}};
    for (l = 0; l < LINES; l = l + 1) begin
      if (plan_valid[l] & plan_running[l]) begin
        if (plan_complete[l]) begin
          run_work = run_work + {{(WORK_W - BEATS_W) {1'b0}}, plan_left[l*BEATS_W+:BEATS_W]};
        end
        if (plan_room[l*ROOM_W+:ROOM_W] < run_room) begin
          run_room = plan_room[l*ROOM_W+:ROOM_W];
        end
      end
    end
    for (l = 0; l < LINES; l = l + 1) begin
      line_work = run_work + DONE_STEPS +
          {{(WORK_W - BEATS_W) {1'b0}}, plan_left[l*BEATS_W+:BEATS_W]};
      line_need = ((({3'b000, line_work} << 3) - {3'b000, line_work} + 13'd15) >> 4) + ROOM_MARGIN;
      admit_next[l] = plan_valid[l] & ~plan_running[l] &
          ({4'd0, plan_room[l*ROOM_W+:ROOM_W]} >= line_need) & ({4'd0, run_room} >= line_need);
      roomy[l] = plan_room[l*ROOM_W+:ROOM_W] >= FULL_ROOM;
    end
    for (l = 0; l < LINES; l = l + 1) begin
      full_next[l] = ~plan_running[l] & roomy[l] & ((plan_valid & ~roomy) == {LINES{1'b0}});
    end
  end

  // STAGE 0: PICK A LINE
  // A beat waits while a beat of the same slot word is in stage 1 or 2, because its read
  // would come before that beat's write. Among the others, the copy with the fewest raw
  // beats still to arrive goes first, so a copy that completes a block has little left
  // to add when its last beat comes. Among equal counts the line picked last keeps going,
  // which finishes one copy before the next instead of interleaving them.
  reg s1_valid;
  reg s1_emit;
  reg s1_first;
  reg [LINE_W-1:0] s1_line;
  reg [SLOT_W-1:0] s1_slot;
  reg [WORD_W-1:0] s1_word;
  reg s2_valid;
  reg s2_emit;
  reg s2_first;
  reg [LINE_W-1:0] s2_line;
  reg [SLOT_W-1:0] s2_slot;
  reg [WORD_W-1:0] s2_word;

  reg [LINES-1:0] eligible;
  reg [LINE_W-1:0] rr_next;
  reg [LINE_W-1:0] last_pick;
  reg [LINE_W-1:0] pick;
  reg pick_valid;
  reg [LINE_W-1:0] cand;
  reg step_emit;
  reg [LINES-1:0] first_class;
  reg [LINES-1:0] begin_ok;
  wire begin_recent;

  assign begin_recent = (s1_valid & s1_first) | (s2_valid & s2_first);

  always @* begin : begin_check
    integer l;
    for (l = 0; l < LINES; l = l + 1) begin
      begin_ok[l] = (admit_entry[l*ENTRY_W+:ENTRY_W] == step_entry[l*ENTRY_W+:ENTRY_W]) &
          (admit_full[l] | (admit[l] & ~begin_recent));
    end
  end

  always @* begin : pick_line
    integer l;
    integer m;
    for (l = 0; l < LINES; l = l + 1) begin
      step_emit = ~step_first[l] | (step_kind[l*STEP_KIND_W+:STEP_KIND_W] == STEP_TRAILER);
      eligible[l] = step_valid[l] & (~step_first[l] | begin_ok[l]) & ~(step_emit & (
          (s1_valid & s1_emit & (s1_slot == step_slot[l*SLOT_W+:SLOT_W]) &
           (s1_word == step_word[l*WORD_W+:WORD_W])) |
          (s2_valid & s2_emit & (s2_slot == step_slot[l*SLOT_W+:SLOT_W]) &
           (s2_word == step_word[l*WORD_W+:WORD_W]))));
    end
    // Each pair of lines is compared once, in parallel, instead of through a running
    // minimum.
    for (l = 0; l < LINES; l = l + 1) begin
      first_class[l] = eligible[l];
      for (m = 0; m < LINES; m = m + 1) begin
        if ((m != l) & eligible[m] &
            (step_remaining[m*BEATS_W+:BEATS_W] < step_remaining[l*BEATS_W+:BEATS_W])) begin
          first_class[l] = 1'b0;
        end
      end
    end
    pick = rr_next;
    pick_valid = 1'b0;
    for (l = LINES - 1; l >= 0; l = l - 1) begin
      cand = (rr_next + l[LINE_W-1:0] >= LINES) ? rr_next + l[LINE_W-1:0] - LINES[LINE_W-1:0] :
          rr_next + l[LINE_W-1:0];
      if (first_class[cand]) begin
        pick = cand;
        pick_valid = 1'b1;
      end
    end
    if (first_class[last_pick]) begin
      pick = last_pick;
    end
    step_take = {LINES{1'b0}};
    step_take[pick] = pick_valid;
  end

  // STAGE 1: RING WORD REGISTER
  reg [STEP_KIND_W-1:0] s1_kind;
  reg [ENTRY_W-1:0] s1_entry;
  reg s1_last;
  reg [POS_W-1:0] s1_pos;
  reg [POWERS_W-1:0] s1_powers;
  reg [HFH_PLEN_W-1:0] s1_plen;
  reg [HFH_POFF_W-1:0] s1_poff;
  reg s1_parity;
  reg [EPOCH_W-1:0] s1_epoch;
  reg [HFH_DATA_W-1:0] s2_raw;

  // STAGE 2: ALIGN, CRC, TRAILER, SLOT READ
  reg [STEP_KIND_W-1:0] s2_kind;
  reg [ENTRY_W-1:0] s2_entry;
  reg s2_last;
  reg [POS_W-1:0] s2_pos;
  reg [POWERS_W-1:0] s2_powers;
  reg [HFH_PLEN_W-1:0] s2_plen;
  reg [HFH_POFF_W-1:0] s2_poff;
  reg s2_parity;
  reg [EPOCH_W-1:0] s2_epoch;
  reg [HFH_DATA_W-1:0] prev_raw[0:LINES-1];
  reg [31:0] crc_state[0:LINES-1];

  wire [HFH_DATA_W-1:0] s2_cur;
  wire [HFH_DATA_W-1:0] s2_column;
  wire [HFH_KEEP_W-1:0] s2_keep;
  wire [31:0] s2_crc_in;
  wire [31:0] s2_crc_next;
  wire [31:0] s2_crc_final;
  wire [15:0] s2_length;
  wire [HFH_DATA_W-1:0] s2_trailer_beat;
  wire [HFH_DATA_W-1:0] s2_beat;

  assign s2_cur = (s2_kind == STEP_READ) ? s2_raw : {HFH_DATA_W{1'b0}};

  hfh_syn_align u_align (
      .prev_beat  (prev_raw[s2_line]),
      .cur_beat   (s2_cur),
      .poff       (s2_poff),
      .plen       (s2_plen),
      .word       (s2_word),
      .column_beat(s2_column),
      .keep       (s2_keep)
  );

  assign s2_crc_in = crc_state[s2_line];

  hfh_crc32_64 u_crc (
      .crc_in (s2_crc_in),
      .data   (s2_column),
      .keep   (s2_keep),
      .crc_out(s2_crc_next)
  );

  // Length and CRC-32 are big endian in columns 1,472 to 1,477.
  assign s2_crc_final = ~s2_crc_in;
  assign s2_length = {{(16 - HFH_PLEN_W) {1'b0}}, s2_plen};
  assign s2_trailer_beat = {
    16'h0000,
    s2_crc_final[7:0],
    s2_crc_final[15:8],
    s2_crc_final[23:16],
    s2_crc_final[31:24],
    s2_length[7:0],
    s2_length[15:8]
  };
  assign s2_beat = (s2_kind == STEP_TRAILER) ? s2_trailer_beat : s2_column;

  // STAGE 3: MULTIPLY
  reg s3_valid;
  reg s3_emit;
  reg s3_last;
  reg [LINE_W-1:0] s3_line;
  reg [SLOT_W-1:0] s3_slot;
  reg [WORD_W-1:0] s3_word;
  reg [ENTRY_W-1:0] s3_entry;
  reg [POS_W-1:0] s3_pos;
  reg [EPOCH_W-1:0] s3_epoch;
  reg [POWERS_W-1:0] s3_powers;
  reg [HFH_DATA_W-1:0] s3_beat;
  reg s3_word_valid;

  wire [SYN_W-1:0] s3_products;

  genvar gj;
  genvar gi;
  generate
    for (gj = 0; gj < COLS; gj = gj + 1) begin : g_column
      for (gi = 0; gi < SYNDROMES; gi = gi + 1) begin : g_syndrome
        hfh_gf_mul u_mul (
            .a(s3_beat[8*gj+:8]),
            .b(s3_powers[8*gi+:8]),
            .p(s3_products[128*gj+8*gi+:8])
        );
      end
    end
  endgenerate

  // STAGE 4: ADD AND WRITE
  reg s4_valid;
  reg s4_emit;
  reg s4_last;
  reg [LINE_W-1:0] s4_line;
  reg [SLOT_W-1:0] s4_slot;
  reg [WORD_W-1:0] s4_word;
  reg [ENTRY_W-1:0] s4_entry;
  reg [POS_W-1:0] s4_pos;
  reg [EPOCH_W-1:0] s4_epoch;
  reg [SYN_W-1:0] s4_products;
  reg [SYN_W-1:0] s4_old;
  reg s4_word_valid;

  wire [SYN_W-1:0] s4_sum;
  wire s4_live;
  wire s4_write;

  assign s4_sum = s4_products ^ (s4_old & {SYN_W{s4_word_valid}});

  // The end of a copy is reported in its write cycle, to keep the freeze close to the
  // last beat.
  always @* begin
    done_valid = {LINES{1'b0}};
    done_valid[s4_line] = s4_valid & s4_last;
  end
  assign done_entry = {LINES{s4_entry}};
  assign done_ok = {LINES{s4_live}};
  assign s4_live = slot_accum[s4_slot] & (slot_epoch[s4_slot*EPOCH_W+:EPOCH_W] == s4_epoch);
  assign s4_write = s4_valid & s4_emit & s4_live;

  // SLOT RAMS
  // An accumulating slot's ports belong to the engine, the others to hfh_fix and hfh_kes.
  reg [HFH_SLOTS-1:0] ram_re;
  reg [HFH_SLOTS*WORD_W-1:0] ram_raddr;
  reg [HFH_SLOTS-1:0] ram_we;
  reg [HFH_SLOTS*WORD_W-1:0] ram_waddr;
  reg [HFH_SLOTS*SYN_W-1:0] ram_wdata;
  wire [HFH_SLOTS*SYN_W-1:0] ram_rdata;
  reg [WORDS-1:0] word_valid[0:HFH_SLOTS-1];

  always @* begin : slot_ports
    integer s;
    for (s = 0; s < HFH_SLOTS; s = s + 1) begin
      if (slot_accum[s]) begin
        ram_re[s] = s2_valid & s2_emit & (s2_slot == s[SLOT_W-1:0]);
        ram_raddr[s*WORD_W+:WORD_W] = s2_word;
        ram_we[s] = s4_write & (s4_slot == s[SLOT_W-1:0]);
        ram_waddr[s*WORD_W+:WORD_W] = s4_word;
        ram_wdata[s*SYN_W+:SYN_W] = s4_sum;
      end else begin
        ram_re[s] = (fix_syn_rd_valid & (fix_syn_rd_slot == s[SLOT_W-1:0])) |
            (kes_syn_rd_valid & (kes_syn_rd_slot == s[SLOT_W-1:0]));
        ram_raddr[s*WORD_W+:WORD_W] = (fix_syn_rd_valid & (fix_syn_rd_slot == s[SLOT_W-1:0])) ?
            fix_syn_rd_word : kes_syn_rd_word;
        ram_we[s] = kes_syn_wr_valid & (kes_syn_wr_slot == s[SLOT_W-1:0]);
        ram_waddr[s*WORD_W+:WORD_W] = kes_syn_wr_word;
        ram_wdata[s*SYN_W+:SYN_W] = kes_syn_wr_data;
      end
    end
  end

  genvar gs;
  generate
    for (gs = 0; gs < HFH_SLOTS; gs = gs + 1) begin : g_slot
      hfh_ram_1r1w #(
          .WIDTH     (SYN_W),
          .DEPTH     (WORDS),
          .SHORT_LAST(1)
      ) u_slot_ram (
          .clk  (clk),
          .we   (ram_we[gs]),
          .waddr(ram_waddr[gs*WORD_W+:WORD_W]),
          .wdata(ram_wdata[gs*SYN_W+:SYN_W]),
          .re   (ram_re[gs]),
          .raddr(ram_raddr[gs*WORD_W+:WORD_W]),
          .rdata(ram_rdata[gs*SYN_W+:SYN_W])
      );
    end
  endgenerate

  // Read pipelines of hfh_fix and hfh_kes
  reg fix_rd_q;
  reg [SLOT_W-1:0] fix_slot_q;
  reg fix_word_valid_q;
  reg kes_rd_q;
  reg [SLOT_W-1:0] kes_slot_q;
  reg kes_word_valid_q;

  always @(posedge clk or negedge rst_n) begin : engine_regs
    integer l;
    integer s;
    if (!rst_n) begin
      rr_next <= {LINE_W{1'b0}};
      last_pick <= {LINE_W{1'b0}};
      admit <= {LINES{1'b0}};
      admit_full <= {LINES{1'b0}};
      admit_entry <= {(LINES * ENTRY_W) {1'b0}};
      s1_valid <= 1'b0;
      s1_emit <= 1'b0;
      s1_line <= {LINE_W{1'b0}};
      s1_slot <= {SLOT_W{1'b0}};
      s1_word <= {WORD_W{1'b0}};
      s1_kind <= {STEP_KIND_W{1'b0}};
      s1_entry <= {ENTRY_W{1'b0}};
      s1_first <= 1'b0;
      s1_last <= 1'b0;
      s1_pos <= {POS_W{1'b0}};
      s1_powers <= {POWERS_W{1'b0}};
      s1_plen <= {HFH_PLEN_W{1'b0}};
      s1_poff <= {HFH_POFF_W{1'b0}};
      s1_parity <= 1'b0;
      s1_epoch <= {EPOCH_W{1'b0}};
      s2_valid <= 1'b0;
      s2_emit <= 1'b0;
      s2_line <= {LINE_W{1'b0}};
      s2_slot <= {SLOT_W{1'b0}};
      s2_word <= {WORD_W{1'b0}};
      s2_raw <= {HFH_DATA_W{1'b0}};
      s2_kind <= {STEP_KIND_W{1'b0}};
      s2_entry <= {ENTRY_W{1'b0}};
      s2_first <= 1'b0;
      s2_last <= 1'b0;
      s2_pos <= {POS_W{1'b0}};
      s2_powers <= {POWERS_W{1'b0}};
      s2_plen <= {HFH_PLEN_W{1'b0}};
      s2_poff <= {HFH_POFF_W{1'b0}};
      s2_parity <= 1'b0;
      s2_epoch <= {EPOCH_W{1'b0}};
      for (l = 0; l < LINES; l = l + 1) begin
        prev_raw[l]  <= {HFH_DATA_W{1'b0}};
        crc_state[l] <= 32'hFFFF_FFFF;
      end
      s3_valid <= 1'b0;
      s3_emit <= 1'b0;
      s3_last <= 1'b0;
      s3_line <= {LINE_W{1'b0}};
      s3_slot <= {SLOT_W{1'b0}};
      s3_word <= {WORD_W{1'b0}};
      s3_entry <= {ENTRY_W{1'b0}};
      s3_pos <= {POS_W{1'b0}};
      s3_epoch <= {EPOCH_W{1'b0}};
      s3_powers <= {POWERS_W{1'b0}};
      s3_beat <= {HFH_DATA_W{1'b0}};
      s3_word_valid <= 1'b0;
      s4_valid <= 1'b0;
      s4_emit <= 1'b0;
      s4_last <= 1'b0;
      s4_line <= {LINE_W{1'b0}};
      s4_slot <= {SLOT_W{1'b0}};
      s4_word <= {WORD_W{1'b0}};
      s4_entry <= {ENTRY_W{1'b0}};
      s4_pos <= {POS_W{1'b0}};
      s4_epoch <= {EPOCH_W{1'b0}};
      s4_products <= {SYN_W{1'b0}};
      s4_old <= {SYN_W{1'b0}};
      s4_word_valid <= 1'b0;
      trailer_valid <= {LINES{1'b0}};
      trailer_entry <= {(LINES * ENTRY_W) {1'b0}};
      trailer_data <= {(LINES * TRAILER_W) {1'b0}};
      add_valid <= 1'b0;
      add_line <= {LINE_W{1'b0}};
      add_slot <= {SLOT_W{1'b0}};
      add_pos <= {POS_W{1'b0}};
      for (s = 0; s < HFH_SLOTS; s = s + 1) begin
        word_valid[s] <= {WORDS{1'b0}};
      end
      fix_rd_q <= 1'b0;
      fix_slot_q <= {SLOT_W{1'b0}};
      fix_word_valid_q <= 1'b0;
      kes_rd_q <= 1'b0;
      kes_slot_q <= {SLOT_W{1'b0}};
      kes_word_valid_q <= 1'b0;
      syn_fix_rd_data <= {SYN_W{1'b0}};
      syn_kes_rd_data <= {SYN_W{1'b0}};
    end else if (clear) begin
      rr_next <= {LINE_W{1'b0}};
      last_pick <= {LINE_W{1'b0}};
      admit <= {LINES{1'b0}};
      admit_full <= {LINES{1'b0}};
      s1_valid <= 1'b0;
      s2_valid <= 1'b0;
      s3_valid <= 1'b0;
      s4_valid <= 1'b0;
      trailer_valid <= {LINES{1'b0}};
      add_valid <= 1'b0;
      for (s = 0; s < HFH_SLOTS; s = s + 1) begin
        word_valid[s] <= {WORDS{1'b0}};
      end
      fix_rd_q <= 1'b0;
      kes_rd_q <= 1'b0;
    end else begin

      // Admission
      admit <= admit_next;
      admit_full <= full_next;
      admit_entry <= plan_entry;

      // Stage 0 to 1
      s1_valid <= pick_valid;
      if (pick_valid) begin
        rr_next <= (pick == LINES - 1) ? {LINE_W{1'b0}} : pick + 2'd1;
        last_pick <= pick;
        s1_line <= pick;
        s1_kind <= step_kind[pick*STEP_KIND_W+:STEP_KIND_W];
        s1_emit <= ~step_first[pick] | (step_kind[pick*STEP_KIND_W+:STEP_KIND_W] == STEP_TRAILER);
        s1_slot <= step_slot[pick*SLOT_W+:SLOT_W];
        s1_word <= step_word[pick*WORD_W+:WORD_W];
        s1_entry <= step_entry[pick*ENTRY_W+:ENTRY_W];
        s1_first <= step_first[pick];
        s1_last <= step_last[pick];
        s1_pos <= step_pos[pick*POS_W+:POS_W];
        s1_powers <= step_powers[pick*POWERS_W+:POWERS_W];
        s1_plen <= step_plen[pick*HFH_PLEN_W+:HFH_PLEN_W];
        s1_poff <= step_poff[pick*HFH_POFF_W+:HFH_POFF_W];
        s1_parity <= step_parity[pick];
        s1_epoch <= step_epoch[pick*EPOCH_W+:EPOCH_W];
      end

      // Stage 1 to 2
      s2_valid <= s1_valid;
      s2_emit <= s1_emit;
      s2_line <= s1_line;
      s2_slot <= s1_slot;
      s2_word <= s1_word;
      s2_raw <= ring_data[s1_line*HFH_DATA_W+:HFH_DATA_W];
      s2_kind <= s1_kind;
      s2_entry <= s1_entry;
      s2_first <= s1_first;
      s2_last <= s1_last;
      s2_pos <= s1_pos;
      s2_powers <= s1_powers;
      s2_plen <= s1_plen;
      s2_poff <= s1_poff;
      s2_parity <= s1_parity;
      s2_epoch <= s1_epoch;

      // Stage 2 to 3
      trailer_valid <= {LINES{1'b0}};
      if (s2_valid) begin
        if (s2_kind != STEP_TRAILER) begin
          prev_raw[s2_line] <= s2_cur;
        end
        if (s2_first) begin
          crc_state[s2_line] <= 32'hFFFF_FFFF;
        end else if (s2_kind != STEP_TRAILER) begin
          crc_state[s2_line] <= s2_crc_next;
        end
        if ((s2_kind == STEP_TRAILER) & ~s2_parity) begin
          trailer_valid[s2_line] <= 1'b1;
          trailer_entry[s2_line*ENTRY_W+:ENTRY_W] <= s2_entry;
          trailer_data[s2_line*TRAILER_W+:TRAILER_W] <= {s2_length, s2_crc_final};
        end
      end
      s3_valid <= s2_valid;
      s3_emit <= s2_emit;
      s3_last <= s2_last;
      s3_line <= s2_line;
      s3_slot <= s2_slot;
      s3_word <= s2_word;
      s3_entry <= s2_entry;
      s3_pos <= s2_pos;
      s3_epoch <= s2_epoch;
      s3_powers <= s2_powers;
      s3_beat <= s2_beat;
      s3_word_valid <= word_valid[s2_slot][s2_word];

      // Stage 3 to 4
      s4_valid <= s3_valid;
      s4_emit <= s3_emit;
      s4_last <= s3_last;
      s4_line <= s3_line;
      s4_slot <= s3_slot;
      s4_word <= s3_word;
      s4_entry <= s3_entry;
      s4_pos <= s3_pos;
      s4_epoch <= s3_epoch;
      s4_products <= s3_products;
      s4_old <= ram_rdata[s3_slot*SYN_W+:SYN_W];
      s4_word_valid <= s3_word_valid;

      add_valid <= s4_write;
      add_line <= s4_line;
      add_slot <= s4_slot;
      add_pos <= s4_pos;

      // Word valid bits
      for (s = 0; s < HFH_SLOTS; s = s + 1) begin
        if (slot_take[s]) begin
          word_valid[s] <= {WORDS{1'b0}};
        end else if (ram_we[s]) begin
          word_valid[s][ram_waddr[s*WORD_W+:WORD_W]] <= 1'b1;
        end
      end

      // hfh_fix and hfh_kes reads, returned from a register
      fix_rd_q <= fix_syn_rd_valid;
      fix_slot_q <= fix_syn_rd_slot;
      fix_word_valid_q <= word_valid[fix_syn_rd_slot][fix_syn_rd_word];
      kes_rd_q <= kes_syn_rd_valid;
      kes_slot_q <= kes_syn_rd_slot;
      kes_word_valid_q <= word_valid[kes_syn_rd_slot][kes_syn_rd_word];
      if (fix_rd_q) begin
        syn_fix_rd_data <= ram_rdata[fix_slot_q*SYN_W+:SYN_W] & {SYN_W{fix_word_valid_q}};
      end
      if (kes_rd_q) begin
        syn_kes_rd_data <= ram_rdata[kes_slot_q*SYN_W+:SYN_W] & {SYN_W{kes_word_valid_q}};
      end
    end
  end

endmodule
