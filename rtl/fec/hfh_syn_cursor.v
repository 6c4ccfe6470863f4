// Engine cursor of one staging ring, with its admission plan, read port and write guard.

module hfh_syn_cursor (
    clk,
    rst_n,
    clear,
    rec_valid,
    rec_cur,
    rec_hdr,
    rec_decided,
    rec_added,
    rec_dead,
    rec_stopped,
    rec_done,
    rec_ended,
    rec_parity,
    rec_start,
    rec_count,
    rec_need,
    rec_cols,
    rec_slot,
    rec_epoch,
    wr_ptr,
    beat_valid,
    slot_accum,
    slot_epoch,
    step_valid,
    step_take,
    step_kind,
    step_word,
    step_entry,
    step_first,
    step_last,
    step_slot,
    step_parity,
    step_epoch,
    step_remaining,
    plan_valid,
    plan_entry,
    plan_running,
    plan_complete,
    plan_room,
    plan_left,
    cur_ptr,
    cur_run,
    cur_pass,
    cur_halt,
    cur_begin,
    copy_rd_valid,
    copy_entry,
    copy_rd_t,
    copy_rd_grant,
    guard,
    overrun,
    ring_re,
    ring_raddr
);

  `include "hfh_defs.vh"

  localparam RING_ADDR_W = 9;
  localparam [RING_ADDR_W:0] RING_DEPTH_W1 = 10'd384;
  localparam ENTRIES = 8;
  localparam ENTRY_W = 3;
  localparam BEATS_W = 8;
  localparam SLOT_W = HFH_SLOT_W;
  localparam EPOCH_W = 4;
  localparam WORD_W = HFH_SYN_WORD_IDX_W;
  localparam [WORD_W-1:0] TRAILER_WORD = 8'd184;

  // Step kinds
  localparam STEP_KIND_W = 2;
  localparam [STEP_KIND_W-1:0] STEP_READ = 2'd0;
  localparam [STEP_KIND_W-1:0] STEP_ZERO = 2'd1;
  localparam [STEP_KIND_W-1:0] STEP_TRAILER = 2'd2;

  input wire clk;
  input wire rst_n;
  input wire clear;

  input wire [ENTRIES-1:0] rec_valid;
  input wire [ENTRIES-1:0] rec_cur;
  input wire [ENTRIES-1:0] rec_hdr;
  input wire [ENTRIES-1:0] rec_decided;
  input wire [ENTRIES-1:0] rec_added;
  input wire [ENTRIES-1:0] rec_dead;
  input wire [ENTRIES-1:0] rec_stopped;
  input wire [ENTRIES-1:0] rec_done;
  input wire [ENTRIES-1:0] rec_ended;
  input wire [ENTRIES-1:0] rec_parity;
  input wire [ENTRIES*RING_ADDR_W-1:0] rec_start;
  input wire [ENTRIES*BEATS_W-1:0] rec_count;
  input wire [ENTRIES*BEATS_W-1:0] rec_need;
  input wire [ENTRIES*BEATS_W-1:0] rec_cols;
  input wire [ENTRIES*SLOT_W-1:0] rec_slot;
  input wire [ENTRIES*EPOCH_W-1:0] rec_epoch;

  input wire [RING_ADDR_W-1:0] wr_ptr;
  input wire beat_valid;
  input wire [HFH_SLOTS-1:0] slot_accum;
  input wire [HFH_SLOTS*EPOCH_W-1:0] slot_epoch;

  output wire step_valid;
  input wire step_take;
  output wire [STEP_KIND_W-1:0] step_kind;
  output wire [WORD_W-1:0] step_word;
  output wire [ENTRY_W-1:0] step_entry;
  output wire step_first;
  output wire step_last;
  output wire [SLOT_W-1:0] step_slot;
  output wire step_parity;
  output wire [EPOCH_W-1:0] step_epoch;
  output wire [BEATS_W-1:0] step_remaining;  // raw beats of the copy still to arrive

  output reg plan_valid;
  output reg [ENTRY_W-1:0] plan_entry;
  output reg plan_running;
  output reg plan_complete;  // every raw beat that the add reads is in
  output reg [RING_ADDR_W-1:0] plan_room;  // beats the line can write before the first beat
  output reg [BEATS_W-1:0] plan_left;  // steps left

  output reg [ENTRY_W-1:0] cur_ptr;
  output reg cur_run;  // cursor record is streaming steps
  output wire cur_pass;  // the cursor leaves its record
  output wire cur_halt;  // the record's add ends unfinished
  output wire cur_begin;  // the record's first step is taken

  input wire copy_rd_valid;
  input wire [ENTRY_W-1:0] copy_entry;
  input wire [BEATS_W-1:0] copy_rd_t;
  output wire copy_rd_grant;

  output wire guard;  // the line beat is discarded
  output reg [ENTRIES-1:0] overrun;  // records whose first beat is written over

  output wire ring_re;
  output wire [RING_ADDR_W-1:0] ring_raddr;

  reg [BEATS_W-1:0] cur_t;
  reg lend;  // the read port belongs to the copier in this cycle

  function automatic [RING_ADDR_W-1:0] ring_add;
    input [RING_ADDR_W-1:0] base;
    input [BEATS_W-1:0] offset;
    reg [  RING_ADDR_W:0] sum;
    reg [RING_ADDR_W-1:0] wrapped;
    begin
      sum = {1'b0, base} + {{(RING_ADDR_W + 1 - BEATS_W) {1'b0}}, offset};
      wrapped = sum[RING_ADDR_W-1:0] - RING_DEPTH_W1[RING_ADDR_W-1:0];
      ring_add = (sum >= RING_DEPTH_W1) ? wrapped : sum[RING_ADDR_W-1:0];
    end
  endfunction

  // CURSOR RECORD
  wire [RING_ADDR_W-1:0] start;
  wire [BEATS_W-1:0] count;
  wire [BEATS_W-1:0] need;  // raw beats that hold the payload
  wire [BEATS_W-1:0] cols;  // column beats of the payload
  wire [SLOT_W-1:0] slot;
  wire [EPOCH_W-1:0] epoch;

  assign start = rec_start[cur_ptr*RING_ADDR_W+:RING_ADDR_W];
  assign count = rec_count[cur_ptr*BEATS_W+:BEATS_W];
  assign need  = rec_need[cur_ptr*BEATS_W+:BEATS_W];
  assign cols  = rec_cols[cur_ptr*BEATS_W+:BEATS_W];
  assign slot  = rec_slot[cur_ptr*SLOT_W+:SLOT_W];
  assign epoch = rec_epoch[cur_ptr*EPOCH_W+:EPOCH_W];

  // STEPS
  wire cur_ready;
  wire cur_live;
  wire cur_skip;
  wire cur_stop;
  wire [BEATS_W-1:0] cur_last_t;
  wire cur_read_ok;
  wire cur_beyond;
  wire cur_is_trailer;
  wire step_reads;
  wire [RING_ADDR_W-1:0] step_addr;

  // The cursor stops at a record it has passed, which it meets again when all eight
  // records are in use.
  assign cur_ready = rec_valid[cur_ptr] & ~rec_cur[cur_ptr] & rec_hdr[cur_ptr] &
      rec_decided[cur_ptr];
  // A slot that was freed and taken again by a later block is not the record's slot.
  assign cur_live = rec_added[cur_ptr] & ~rec_dead[cur_ptr] & ~rec_stopped[cur_ptr] &
      slot_accum[slot] & (slot_epoch[slot*EPOCH_W+:EPOCH_W] == epoch);
  assign cur_skip = cur_ready & ~cur_run & ~cur_live;
  // A run that loses its slot stops, and its position stays adding.
  assign cur_stop = cur_run & cur_ready & ~cur_live;
  assign cur_last_t = rec_parity[cur_ptr] ? cols : cols + 8'd1;
  assign cur_beyond = (cur_t >= need) | (rec_ended[cur_ptr] & (cur_t >= count));
  assign cur_read_ok = (cur_t < count) | rec_ended[cur_ptr];
  assign cur_is_trailer = ~rec_parity[cur_ptr] & (cur_t == cur_last_t);
  assign step_reads = ~cur_is_trailer & ~cur_beyond;

  // A read step waits while the port is lent to the copier.
  assign step_valid = cur_ready & cur_live & (cur_is_trailer | cur_beyond | cur_read_ok) &
      ~(lend & step_reads);
  assign step_kind = cur_is_trailer ? STEP_TRAILER : (cur_beyond ? STEP_ZERO : STEP_READ);
  assign step_addr = ring_add(start, cur_t);
  assign step_word = cur_is_trailer ? TRAILER_WORD : cur_t - 8'd1;
  assign step_entry = cur_ptr;
  assign step_first = (cur_t == {BEATS_W{1'b0}});
  assign step_last = (cur_t == cur_last_t);
  assign step_slot = slot;
  assign step_parity = rec_parity[cur_ptr];
  assign step_epoch = epoch;
  assign step_remaining = (rec_ended[cur_ptr] | (count >= need)) ? {BEATS_W{1'b0}} : need - count;

  assign cur_pass = cur_skip | cur_stop | (step_valid & step_take & step_last);
  assign cur_halt = (cur_skip & rec_added[cur_ptr] & ~rec_done[cur_ptr]) | cur_stop;
  assign cur_begin = step_valid & step_take & step_first;

  // ADMISSION PLAN
  // Room and steps left of the cursor record, registered for the engine's admission.
  wire [  RING_ADDR_W:0] room_diff;
  wire [RING_ADDR_W-1:0] room_now;

  assign room_diff = {1'b0, start} - {1'b0, wr_ptr};
  assign room_now = room_diff[RING_ADDR_W] ?
      room_diff[RING_ADDR_W-1:0] + RING_DEPTH_W1[RING_ADDR_W-1:0] : room_diff[RING_ADDR_W-1:0];

  // READ PORT
  // A read step reads the ring whether or not the engine takes it, which keeps the engine's
  // line pick off the port. When the engine leaves such a step waiting and the copier asks,
  // the port goes to the copier in the next cycle, so a waiting add never starves a suspect
  // copy. A read of the word being written is dropped, because the regfile does not define
  // it, and only a record that is being overrun can ask for it.
  wire engine_read;
  wire copy_read;
  wire [RING_ADDR_W-1:0] copy_addr;
  wire engine_hit;
  wire copy_hit;
  wire lend_next;

  assign engine_read = step_valid & step_reads;
  assign copy_addr = ring_add(rec_start[copy_entry*RING_ADDR_W+:RING_ADDR_W], copy_rd_t);
  assign copy_read = copy_rd_valid & ~engine_read;
  assign copy_rd_grant = copy_read;
  assign ring_raddr = engine_read ? step_addr : copy_addr;
  assign engine_hit = beat_valid & (step_addr == wr_ptr);
  assign copy_hit = beat_valid & (copy_addr == wr_ptr);
  assign ring_re = engine_read ? ~engine_hit : (copy_read & ~copy_hit);
  assign lend_next = engine_read & ~step_take & copy_rd_valid;

  // WRITE GUARD
  // The writer never reaches the first beat of a running add. Such a beat is discarded
  // instead and the packet it belongs to is dropped, so an add that has begun always
  // finishes. Elsewhere a held record whose first beat is written over is dropped.
  reg [ENTRIES-1:0] at_start;

  always @* begin : overrun_hits
    integer i;
    for (i = 0; i < ENTRIES; i = i + 1) begin
      at_start[i] = rec_start[i*RING_ADDR_W+:RING_ADDR_W] == wr_ptr;
      overrun[i]  = beat_valid & ~guard & rec_valid[i] & ~rec_dead[i] & at_start[i];
    end
  end

  assign guard = beat_valid & cur_run & at_start[cur_ptr];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_ptr <= {ENTRY_W{1'b0}};
      cur_run <= 1'b0;
      cur_t <= {BEATS_W{1'b0}};
      lend <= 1'b0;
      plan_valid <= 1'b0;
      plan_entry <= {ENTRY_W{1'b0}};
      plan_running <= 1'b0;
      plan_complete <= 1'b0;
      plan_room <= {RING_ADDR_W{1'b0}};
      plan_left <= {BEATS_W{1'b0}};
    end else if (clear) begin
      cur_ptr <= {ENTRY_W{1'b0}};
      cur_run <= 1'b0;
      cur_t <= {BEATS_W{1'b0}};
      lend <= 1'b0;
      plan_valid <= 1'b0;
      plan_running <= 1'b0;
    end else begin

      // Admission plan
      plan_valid <= cur_ready & cur_live;
      plan_entry <= cur_ptr;
      plan_running <= cur_run;
      plan_complete <= (step_remaining == {BEATS_W{1'b0}});
      plan_room <= room_now;
      plan_left <= cur_last_t + 8'd1 - cur_t;

      lend <= lend_next;

      // Steps
      if (cur_skip) begin
        cur_ptr <= cur_ptr + 3'd1;
      end else if (cur_stop) begin
        cur_run <= 1'b0;
        cur_t   <= {BEATS_W{1'b0}};
        cur_ptr <= cur_ptr + 3'd1;
      end else if (step_valid & step_take) begin
        if (step_last) begin
          cur_run <= 1'b0;
          cur_t   <= {BEATS_W{1'b0}};
          cur_ptr <= cur_ptr + 3'd1;
        end else begin
          cur_run <= 1'b1;
          cur_t   <= cur_t + 8'd1;
        end
      end
    end
  end

endmodule
