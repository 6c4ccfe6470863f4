// Staging ring of one line with its packet records, pairing, events and drops.

module hfh_syn_ring (
    clk,
    rst_n,
    clear,
    beat_valid,
    beat_data,
    beat_first,
    beat_last,
    hdr_valid,
    hdr_kind,
    hdr_channel,
    hdr_seq,
    hdr_count,
    hdr_plen,
    hdr_poff,
    hdr_fec,
    fc_valid,
    fc_bad,
    req_valid,
    req_ready,
    req_entry,
    req_kind,
    req_channel,
    req_seq,
    req_count,
    req_fec,
    res_valid,
    res_entry,
    res_placed,
    res_added,
    res_slot,
    res_pos,
    res_powers,
    res_epoch,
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
    done_valid,
    done_entry,
    done_ok,
    trailer_valid,
    trailer_entry,
    trailer_data,
    evt_valid,
    evt_slot,
    evt_pos,
    evt_resolve,
    evt_bad,
    evt_entry,
    drop_valid,
    drop_slot,
    drop_pos,
    sus_release_valid,
    sus_release_entry,
    copy_busy,
    copy_entry,
    copy_rd_valid,
    copy_rd_t,
    copy_rd_grant,
    copy_plen,
    copy_poff,
    copy_parity,
    copy_need,
    copy_count,
    copy_ended,
    copy_dead,
    copy_trailer,
    rd_data
);

  `include "hfh_defs.vh"

  localparam RING_DEPTH = 384;  // two radio frames of 192 beats
  localparam RING_ADDR_W = 9;
  localparam ENTRIES = 8;
  localparam ENTRY_W = 3;
  localparam BEATS_W = 8;
  localparam SLOT_W = HFH_SLOT_W;
  localparam POS_W = HFH_FEC_POS_W;
  localparam POWERS_W = 128;
  localparam TRAILER_W = 48;
  localparam EPOCH_W = 4;
  localparam WORD_W = HFH_SYN_WORD_IDX_W;
  localparam [BEATS_W-1:0] PARITY_COLUMN_BEATS = 8'd185;
  localparam STEP_KIND_W = 2;
  localparam SERIAL_W = 4;

  input wire clk;
  input wire rst_n;
  input wire clear;

  input wire beat_valid;
  input wire [HFH_DATA_W-1:0] beat_data;
  input wire beat_first;
  input wire beat_last;

  input wire hdr_valid;
  input wire [HFH_KIND_W-1:0] hdr_kind;
  input wire [HFH_CH_W-1:0] hdr_channel;
  input wire [HFH_SEQ_W-1:0] hdr_seq;
  input wire [HFH_CNT_W-1:0] hdr_count;
  input wire [HFH_PLEN_W-1:0] hdr_plen;
  input wire [HFH_POFF_W-1:0] hdr_poff;
  input wire [31:0] hdr_fec;

  input wire fc_valid;
  input wire fc_bad;

  output wire req_valid;
  input wire req_ready;
  output wire [ENTRY_W-1:0] req_entry;
  output wire [HFH_KIND_W-1:0] req_kind;
  output wire [HFH_CH_W-1:0] req_channel;
  output wire [HFH_SEQ_W-1:0] req_seq;
  output wire [HFH_CNT_W-1:0] req_count;
  output wire [31:0] req_fec;

  input wire res_valid;
  input wire [ENTRY_W-1:0] res_entry;
  input wire res_placed;
  input wire res_added;
  input wire [SLOT_W-1:0] res_slot;
  input wire [POS_W-1:0] res_pos;
  input wire [POWERS_W-1:0] res_powers;
  input wire [EPOCH_W-1:0] res_epoch;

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
  output wire [POS_W-1:0] step_pos;
  output wire [POWERS_W-1:0] step_powers;
  output wire [HFH_PLEN_W-1:0] step_plen;
  output wire [HFH_POFF_W-1:0] step_poff;
  output wire step_parity;
  output wire [EPOCH_W-1:0] step_epoch;
  output wire [BEATS_W-1:0] step_remaining;  // raw beats of the copy still to arrive

  output wire plan_valid;
  output wire [ENTRY_W-1:0] plan_entry;
  output wire plan_running;
  output wire plan_complete;
  output wire [RING_ADDR_W-1:0] plan_room;
  output wire [BEATS_W-1:0] plan_left;

  input wire done_valid;
  input wire [ENTRY_W-1:0] done_entry;
  input wire done_ok;

  input wire trailer_valid;
  input wire [ENTRY_W-1:0] trailer_entry;
  input wire [TRAILER_W-1:0] trailer_data;

  output wire evt_valid;
  output wire [SLOT_W-1:0] evt_slot;
  output wire [POS_W-1:0] evt_pos;
  output wire evt_resolve;
  output wire evt_bad;
  output wire [ENTRY_W-1:0] evt_entry;

  output wire drop_valid;
  output wire [SLOT_W-1:0] drop_slot;
  output wire [POS_W-1:0] drop_pos;

  input wire sus_release_valid;
  input wire [ENTRY_W-1:0] sus_release_entry;

  input wire copy_busy;
  input wire [ENTRY_W-1:0] copy_entry;
  input wire copy_rd_valid;
  input wire [BEATS_W-1:0] copy_rd_t;
  output wire copy_rd_grant;
  output wire [HFH_PLEN_W-1:0] copy_plen;
  output wire [HFH_POFF_W-1:0] copy_poff;
  output wire copy_parity;
  output wire [BEATS_W-1:0] copy_need;
  output wire [BEATS_W-1:0] copy_count;
  output wire copy_ended;
  output wire copy_dead;
  output wire [TRAILER_W-1:0] copy_trailer;

  output wire [HFH_DATA_W-1:0] rd_data;

  // ENTRY TABLE
  reg [ENTRIES-1:0] e_valid;
  reg [ENTRIES-1:0] e_hdr;
  reg [ENTRIES-1:0] e_fc;
  reg [ENTRIES-1:0] e_bad;
  reg [ENTRIES-1:0] e_ended;
  reg [ENTRIES-1:0] e_decided;
  reg [ENTRIES-1:0] e_placed;
  reg [ENTRIES-1:0] e_added;
  reg [ENTRIES-1:0] e_done;
  reg [ENTRIES-1:0] e_stopped;
  reg [ENTRIES-1:0] e_began;  // the first step was taken
  reg [ENTRIES-1:0] e_dead;
  reg [ENTRIES-1:0] e_evt;
  reg [ENTRIES-1:0] e_cur;  // the cursor has passed the record
  reg [ENTRIES-1:0] e_sus;
  reg [ENTRIES-1:0] e_parity;
  reg [ENTRIES-1:0] e_dropped;  // the drop of its position went out
  reg [RING_ADDR_W-1:0] e_start[0:ENTRIES-1];
  reg [BEATS_W-1:0] e_count[0:ENTRIES-1];
  reg [BEATS_W-1:0] e_need[0:ENTRIES-1];  // raw beats that hold the payload
  reg [BEATS_W-1:0] e_cols[0:ENTRIES-1];  // column beats of the payload
  reg [HFH_PLEN_W-1:0] e_plen[0:ENTRIES-1];
  reg [HFH_POFF_W-1:0] e_poff[0:ENTRIES-1];
  reg [SLOT_W-1:0] e_slot[0:ENTRIES-1];
  reg [POS_W-1:0] e_pos[0:ENTRIES-1];
  reg [POWERS_W-1:0] e_powers[0:ENTRIES-1];
  reg [TRAILER_W-1:0] e_trailer[0:ENTRIES-1];
  reg [EPOCH_W-1:0] e_epoch[0:ENTRIES-1];

  reg [ENTRY_W-1:0] alloc_ptr;
  reg [ENTRY_W-1:0] hdr_ptr;
  reg [ENTRY_W-1:0] fc_ptr;
  reg [ENTRY_W-1:0] evt_ptr;
  reg [ENTRY_W-1:0] rel_ptr;

  reg [RING_ADDR_W-1:0] wr_ptr;
  reg cur_tracked;
  reg [ENTRY_W-1:0] cur_entry;


  // RING MEMORY
  wire ring_re;
  wire [RING_ADDR_W-1:0] ring_raddr;
  wire ring_we;
  wire guard;
  wire table_full;

  assign ring_we = beat_valid & ~guard;
  assign table_full = e_valid[alloc_ptr];

  hfh_ram_1r1w #(
      .WIDTH(HFH_DATA_W),
      .DEPTH(RING_DEPTH)
  ) u_ring (
      .clk  (clk),
      .we   (ring_we),
      .waddr(wr_ptr),
      .wdata(beat_data),
      .re   (ring_re),
      .raddr(ring_raddr),
      .rdata(rd_data)
  );

  // HEADER AND CHECK QUEUES
  wire [SERIAL_W-1:0] pkt_serial;
  wire [SERIAL_W-1:0] hdr_serial;
  wire hq_pop;
  wire unused_pairing = ^{pkt_serial, hdr_serial, hq_pop};  // traced by the smoke testbench
  wire hdr_pair;
  wire hdr_place;
  wire [HFH_KIND_W-1:0] hq_kind;
  wire [HFH_PLEN_W-1:0] hq_plen;
  wire [HFH_POFF_W-1:0] hq_poff;
  wire [BEATS_W-1:0] hq_need;
  wire [BEATS_W-1:0] hq_cols;
  wire fc_pair;
  wire fq_bad;

  hfh_syn_queues u_queues (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (clear),
      .hdr_valid    (hdr_valid),
      .hdr_kind     (hdr_kind),
      .hdr_channel  (hdr_channel),
      .hdr_seq      (hdr_seq),
      .hdr_count    (hdr_count),
      .hdr_plen     (hdr_plen),
      .hdr_poff     (hdr_poff),
      .hdr_fec      (hdr_fec),
      .fc_valid     (fc_valid),
      .fc_bad       (fc_bad),
      .pkt_start    (beat_valid & beat_first),
      .pkt_untracked(table_full),
      .pkt_serial   (pkt_serial),
      .hdr_serial   (hdr_serial),
      .hq_pop       (hq_pop),
      .hdr_ptr      (hdr_ptr),
      .hdr_pair     (hdr_pair),
      .hdr_place    (hdr_place),
      .hq_kind      (hq_kind),
      .hq_plen      (hq_plen),
      .hq_poff      (hq_poff),
      .hq_need      (hq_need),
      .hq_cols      (hq_cols),
      .fc_pair      (fc_pair),
      .fq_bad       (fq_bad),
      .req_valid    (req_valid),
      .req_ready    (req_ready),
      .req_entry    (req_entry),
      .req_kind     (req_kind),
      .req_channel  (req_channel),
      .req_seq      (req_seq),
      .req_count    (req_count),
      .req_fec      (req_fec)
  );

  // CURSOR
  wire [ENTRY_W-1:0] cur_ptr;
  wire cur_run;
  wire cur_pass;
  wire cur_halt;
  wire cur_begin;
  wire [ENTRIES-1:0] hit;
  wire [ENTRIES*RING_ADDR_W-1:0] rec_start;
  wire [ENTRIES*BEATS_W-1:0] rec_count;
  wire [ENTRIES*BEATS_W-1:0] rec_need;
  wire [ENTRIES*BEATS_W-1:0] rec_cols;
  wire [ENTRIES*SLOT_W-1:0] rec_slot;
  wire [ENTRIES*EPOCH_W-1:0] rec_epoch;

  genvar gi;
  generate
    for (gi = 0; gi < ENTRIES; gi = gi + 1) begin : g_record
      assign rec_start[gi*RING_ADDR_W+:RING_ADDR_W] = e_start[gi];
      assign rec_count[gi*BEATS_W+:BEATS_W] = e_count[gi];
      assign rec_need[gi*BEATS_W+:BEATS_W] = e_need[gi];
      assign rec_cols[gi*BEATS_W+:BEATS_W] = e_cols[gi];
      assign rec_slot[gi*SLOT_W+:SLOT_W] = e_slot[gi];
      assign rec_epoch[gi*EPOCH_W+:EPOCH_W] = e_epoch[gi];
    end
  endgenerate

  hfh_syn_cursor u_cursor (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (clear),
      .rec_valid     (e_valid),
      .rec_cur       (e_cur),
      .rec_hdr       (e_hdr),
      .rec_decided   (e_decided),
      .rec_added     (e_added),
      .rec_dead      (e_dead),
      .rec_stopped   (e_stopped),
      .rec_done      (e_done),
      .rec_ended     (e_ended),
      .rec_parity    (e_parity),
      .rec_start     (rec_start),
      .rec_count     (rec_count),
      .rec_need      (rec_need),
      .rec_cols      (rec_cols),
      .rec_slot      (rec_slot),
      .rec_epoch     (rec_epoch),
      .wr_ptr        (wr_ptr),
      .beat_valid    (beat_valid),
      .slot_accum    (slot_accum),
      .slot_epoch    (slot_epoch),
      .step_valid    (step_valid),
      .step_take     (step_take),
      .step_kind     (step_kind),
      .step_word     (step_word),
      .step_entry    (step_entry),
      .step_first    (step_first),
      .step_last     (step_last),
      .step_slot     (step_slot),
      .step_parity   (step_parity),
      .step_epoch    (step_epoch),
      .step_remaining(step_remaining),
      .plan_valid    (plan_valid),
      .plan_entry    (plan_entry),
      .plan_running  (plan_running),
      .plan_complete (plan_complete),
      .plan_room     (plan_room),
      .plan_left     (plan_left),
      .cur_ptr       (cur_ptr),
      .cur_run       (cur_run),
      .cur_pass      (cur_pass),
      .cur_halt      (cur_halt),
      .cur_begin     (cur_begin),
      .copy_rd_valid (copy_rd_valid),
      .copy_entry    (copy_entry),
      .copy_rd_t     (copy_rd_t),
      .copy_rd_grant (copy_rd_grant),
      .guard         (guard),
      .overrun       (hit),
      .ring_re       (ring_re),
      .ring_raddr    (ring_raddr)
  );

  // Payload fields of the cursor record
  assign step_pos = e_pos[cur_ptr];
  assign step_powers = e_powers[cur_ptr];
  assign step_plen = e_plen[cur_ptr];
  assign step_poff = e_poff[cur_ptr];

  // COPIER RECORD
  assign copy_plen = e_plen[copy_entry];
  assign copy_poff = e_poff[copy_entry];
  assign copy_parity = e_parity[copy_entry];
  assign copy_need = e_need[copy_entry];
  assign copy_count = e_count[copy_entry];
  assign copy_ended = e_ended[copy_entry];
  assign copy_dead = e_dead[copy_entry];
  assign copy_trailer = e_trailer[copy_entry];

  // EVENTS
  wire evt_ready;
  assign evt_ready = e_valid[evt_ptr] & ~e_evt[evt_ptr] & e_hdr[evt_ptr] & e_decided[evt_ptr] &
      e_fc[evt_ptr] &
      (~e_added[evt_ptr] | e_done[evt_ptr] | e_stopped[evt_ptr] |
       (e_dead[evt_ptr] & ~e_began[evt_ptr])) &
      ~(cur_run & (cur_ptr == evt_ptr));

  // An add that has begun always ends in a done or stopped report, and a record whose first
  // beat is written over after its last step still resolves.
  wire evt_resolve_now;
  assign evt_resolve_now = e_added[evt_ptr] & e_done[evt_ptr] & ~e_stopped[evt_ptr];

  // The event goes out in the cycle the record is ready, to keep the freeze close to the
  // last beat.
  assign evt_valid = evt_ready & e_placed[evt_ptr] &
      (slot_epoch[e_slot[evt_ptr]*EPOCH_W+:EPOCH_W] == e_epoch[evt_ptr]);
  assign evt_slot = e_slot[evt_ptr];
  assign evt_pos = e_pos[evt_ptr];
  assign evt_resolve = evt_resolve_now;
  assign evt_bad = e_bad[evt_ptr];
  assign evt_entry = evt_ptr;

  // DROPS
  // An added record that is overrun before its first step wrote nothing, so its position
  // goes back to not received at once. One drop per cycle, lowest record first.
  reg [ENTRIES-1:0] drop_due;
  reg drop_found;
  reg [ENTRY_W-1:0] drop_entry;

  always @* begin : drop_pick
    integer i;
    drop_due   = e_valid & e_added & e_dead & ~e_began & ~e_dropped;
    drop_found = 1'b0;
    drop_entry = {ENTRY_W{1'b0}};
    for (i = ENTRIES - 1; i >= 0; i = i - 1) begin
      if (drop_due[i]) begin
        drop_found = 1'b1;
        drop_entry = i[ENTRY_W-1:0];
      end
    end
  end

  assign drop_valid = drop_found &
      (slot_epoch[e_slot[drop_entry]*EPOCH_W+:EPOCH_W] == e_epoch[drop_entry]);
  assign drop_slot = e_slot[drop_entry];
  assign drop_pos = e_pos[drop_entry];

  // RELEASE
  wire rel_ready;
  assign rel_ready = e_valid[rel_ptr] & e_evt[rel_ptr] & ~e_sus[rel_ptr] & ~drop_due[rel_ptr] &
      ~(copy_busy & (copy_entry == rel_ptr)) & ~(cur_run & (cur_ptr == rel_ptr));


  always @(posedge clk or negedge rst_n) begin : ring_regs
    integer i;
    if (!rst_n) begin
      e_valid <= {ENTRIES{1'b0}};
      e_hdr <= {ENTRIES{1'b0}};
      e_fc <= {ENTRIES{1'b0}};
      e_bad <= {ENTRIES{1'b0}};
      e_ended <= {ENTRIES{1'b0}};
      e_decided <= {ENTRIES{1'b0}};
      e_placed <= {ENTRIES{1'b0}};
      e_added <= {ENTRIES{1'b0}};
      e_done <= {ENTRIES{1'b0}};
      e_stopped <= {ENTRIES{1'b0}};
      e_began <= {ENTRIES{1'b0}};
      e_dead <= {ENTRIES{1'b0}};
      e_evt <= {ENTRIES{1'b0}};
      e_cur <= {ENTRIES{1'b0}};
      e_sus <= {ENTRIES{1'b0}};
      e_parity <= {ENTRIES{1'b0}};
      e_dropped <= {ENTRIES{1'b0}};
      for (i = 0; i < ENTRIES; i = i + 1) begin
        e_start[i] <= {RING_ADDR_W{1'b0}};
        e_count[i] <= {BEATS_W{1'b0}};
        e_need[i] <= {BEATS_W{1'b0}};
        e_cols[i] <= {BEATS_W{1'b0}};
        e_plen[i] <= {HFH_PLEN_W{1'b0}};
        e_poff[i] <= {HFH_POFF_W{1'b0}};
        e_slot[i] <= {SLOT_W{1'b0}};
        e_pos[i] <= {POS_W{1'b0}};
        e_powers[i] <= {POWERS_W{1'b0}};
        e_trailer[i] <= {TRAILER_W{1'b0}};
        e_epoch[i] <= {EPOCH_W{1'b0}};
      end
      alloc_ptr <= {ENTRY_W{1'b0}};
      hdr_ptr <= {ENTRY_W{1'b0}};
      fc_ptr <= {ENTRY_W{1'b0}};
      evt_ptr <= {ENTRY_W{1'b0}};
      rel_ptr <= {ENTRY_W{1'b0}};
      wr_ptr <= {RING_ADDR_W{1'b0}};
      cur_tracked <= 1'b0;
      cur_entry <= {ENTRY_W{1'b0}};
    end else if (clear) begin
      e_valid <= {ENTRIES{1'b0}};
      e_hdr <= {ENTRIES{1'b0}};
      e_fc <= {ENTRIES{1'b0}};
      e_decided <= {ENTRIES{1'b0}};
      e_added <= {ENTRIES{1'b0}};
      e_done <= {ENTRIES{1'b0}};
      e_stopped <= {ENTRIES{1'b0}};
      e_began <= {ENTRIES{1'b0}};
      e_dead <= {ENTRIES{1'b0}};
      e_evt <= {ENTRIES{1'b0}};
      e_cur <= {ENTRIES{1'b0}};
      e_sus <= {ENTRIES{1'b0}};
      e_dropped <= {ENTRIES{1'b0}};
      alloc_ptr <= {ENTRY_W{1'b0}};
      hdr_ptr <= {ENTRY_W{1'b0}};
      fc_ptr <= {ENTRY_W{1'b0}};
      evt_ptr <= {ENTRY_W{1'b0}};
      rel_ptr <= {ENTRY_W{1'b0}};
      wr_ptr <= {RING_ADDR_W{1'b0}};
      cur_tracked <= 1'b0;
    end else begin

      // Writer
      e_dead <= e_dead | hit;
      if (ring_we) begin
        wr_ptr <= (wr_ptr == RING_DEPTH - 1) ? {RING_ADDR_W{1'b0}} : wr_ptr + 9'd1;
      end
      if (beat_valid) begin
        if (beat_first) begin
          cur_entry <= alloc_ptr;
          if (table_full) begin
            cur_tracked <= 1'b0;
          end else begin
            cur_tracked <= 1'b1;
            alloc_ptr <= alloc_ptr + 3'd1;
            e_valid[alloc_ptr] <= 1'b1;
            e_hdr[alloc_ptr] <= 1'b0;
            e_fc[alloc_ptr] <= 1'b0;
            e_decided[alloc_ptr] <= 1'b0;
            e_placed[alloc_ptr] <= 1'b0;
            e_added[alloc_ptr] <= 1'b0;
            e_done[alloc_ptr] <= 1'b0;
            e_stopped[alloc_ptr] <= 1'b0;
            e_began[alloc_ptr] <= 1'b0;
            e_dead[alloc_ptr] <= guard;
            e_evt[alloc_ptr] <= 1'b0;
            e_cur[alloc_ptr] <= 1'b0;
            e_sus[alloc_ptr] <= 1'b0;
            e_dropped[alloc_ptr] <= 1'b0;
            e_ended[alloc_ptr] <= beat_last;
            e_start[alloc_ptr] <= wr_ptr;
            e_count[alloc_ptr] <= 8'd1;
          end
        end else if (cur_tracked) begin
          if (e_count[cur_entry] != {BEATS_W{1'b1}}) begin
            e_count[cur_entry] <= e_count[cur_entry] + 8'd1;
          end
          if (beat_last) begin
            e_ended[cur_entry] <= 1'b1;
          end
          // A beat that the cursor's guard discards kills the packet it belongs to.
          if (guard & (cur_entry != cur_ptr)) begin
            e_dead[cur_entry] <= 1'b1;
          end
        end
      end

      // Header pairing
      if (hdr_pair) begin
        hdr_ptr <= hdr_ptr + 3'd1;
        e_hdr[hdr_ptr] <= 1'b1;
        e_plen[hdr_ptr] <= hq_plen;
        e_poff[hdr_ptr] <= hq_poff;
        e_need[hdr_ptr] <= hq_need;
        e_parity[hdr_ptr] <= (hq_kind == HFH_KIND_PARITY);
        e_cols[hdr_ptr] <= (hq_kind == HFH_KIND_PARITY) ? PARITY_COLUMN_BEATS : hq_cols;
        if (!hdr_place) begin
          e_decided[hdr_ptr] <= 1'b1;
        end
      end

      // Check pairing
      if (fc_pair) begin
        fc_ptr <= fc_ptr + 3'd1;
        e_fc[fc_ptr] <= 1'b1;
        e_bad[fc_ptr] <= fq_bad;
      end

      // Placement result
      if (res_valid) begin
        e_decided[res_entry] <= 1'b1;
        e_placed[res_entry] <= res_placed;
        e_added[res_entry] <= res_added;
        e_slot[res_entry] <= res_slot;
        e_pos[res_entry] <= res_pos;
        e_powers[res_entry] <= res_powers;
        e_epoch[res_entry] <= res_epoch;
      end

      // Cursor
      if (cur_pass) begin
        e_cur[cur_ptr] <= 1'b1;
      end
      if (cur_halt) begin
        e_stopped[cur_ptr] <= 1'b1;
      end
      if (cur_begin) begin
        e_began[cur_ptr] <= 1'b1;
      end

      // Engine reports
      if (done_valid) begin
        if (done_ok) begin
          e_done[done_entry] <= 1'b1;
        end else begin
          e_stopped[done_entry] <= 1'b1;
        end
      end
      if (trailer_valid) begin
        e_trailer[trailer_entry] <= trailer_data;
      end

      // Drops
      if (drop_found) begin
        e_dropped[drop_entry] <= 1'b1;
      end

      // Events in record order
      if (evt_ready) begin
        evt_ptr <= evt_ptr + 3'd1;
        e_evt[evt_ptr] <= 1'b1;
        if (evt_valid & evt_resolve_now & e_bad[evt_ptr]) begin
          e_sus[evt_ptr] <= 1'b1;
        end
      end
      if (sus_release_valid) begin
        e_sus[sus_release_entry] <= 1'b0;
      end

      // Release in record order
      if (rel_ready) begin
        rel_ptr <= rel_ptr + 3'd1;
        e_valid[rel_ptr] <= 1'b0;
      end
    end
  end

endmodule
