module hfh_syn_chk #(
    parameter int SLOTS = 4,
    parameter int POSITIONS = 64
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic [2:0] rx_hdr_valid,
    input logic [2:0] rx_fc_valid,
    input logic [2:0] hdr_queue_full,
    input logic [2:0] fc_queue_full,
    input logic [2:0] copy_push,
    input logic [2:0] copy_queue_full,
    input logic add_valid,
    input logic [1:0] add_slot,
    input logic [5:0] add_pos,
    input logic [1:0] add_line,
    input logic take_valid,
    input logic [1:0] take_slot,
    input logic [SLOTS-1:0] slot_busy,
    input logic [SLOTS-1:0] slot_accum,
    input logic [SLOTS*POSITIONS*2-1:0] pos_state,
    input logic engine_add_valid,
    input logic [1:0] engine_add_line,
    input logic [1:0] engine_add_slot,
    input logic [5:0] engine_add_pos,
    input logic [2:0] evt_valid,
    input logic [5:0] evt_slot,
    input logic [17:0] evt_pos,
    input logic [2:0] evt_resolve,
    input logic [2:0] drop_valid,
    input logic [5:0] drop_slot,
    input logic [17:0] drop_pos,
    input logic [23:0] drop_due,
    input logic syn_job_valid,
    input logic [1:0] syn_job_slot,
    input logic fix_slot_done_valid,
    input logic [1:0] fix_slot_done_slot,
    input logic fix_syn_rd_valid,
    input logic [1:0] fix_syn_rd_slot,
    input logic kes_syn_rd_valid,
    input logic [1:0] kes_syn_rd_slot,
    input logic [7:0] kes_syn_rd_word,
    input logic kes_syn_wr_valid,
    input logic [1:0] kes_syn_wr_slot,
    input logic [7:0] kes_syn_wr_word,
    input logic sus_wr_valid,
    input logic sus_wr_ready,
    input logic [5:0] sus_wr_row,
    input logic [63:0] sus_wr_data,
    input logic sus_wr_last
);

  localparam logic [1:0] POS_EMPTY = 2'd0;
  localparam logic [1:0] POS_ADDING = 2'd1;

  function automatic logic [1:0] state_of(input logic [1:0] slot, input logic [5:0] pos);
    return pos_state[(int'(slot)*POSITIONS+int'(pos))*2+:2];
  endfunction

  // SHADOW OF THE ADDING LINES, THEIR WRITES AND THE JOBS
  logic [1:0] adder[SLOTS][POSITIONS];
  logic written[SLOTS][POSITIONS];
  logic [SLOTS-1:0] job_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_open <= '0;
      for (int s = 0; s < SLOTS; s++) begin
        for (int p = 0; p < POSITIONS; p++) begin
          adder[s][p]   <= '0;
          written[s][p] <= 1'b0;
        end
      end
    end else if (clear) begin
      job_open <= '0;
      for (int s = 0; s < SLOTS; s++) begin
        for (int p = 0; p < POSITIONS; p++) written[s][p] <= 1'b0;
      end
    end else begin
      if (engine_add_valid) written[engine_add_slot][engine_add_pos] <= 1'b1;
      if (take_valid) begin
        for (int p = 0; p < POSITIONS; p++) written[take_slot][p] <= 1'b0;
      end
      if (add_valid) begin
        adder[add_slot][add_pos]   <= add_line;
        written[add_slot][add_pos] <= 1'b0;
      end
      if (syn_job_valid) job_open[syn_job_slot] <= 1'b1;
      if (fix_slot_done_valid) job_open[fix_slot_done_slot] <= 1'b0;
    end
  end

  // EXACTLY ONCE
  // A position starts adding only when it is empty in an accumulating slot (or in the slot
  // taken in the same cycle), and every column beat written belongs to the line adding it.
  a_add_empty :
  assert property (@(posedge clk) disable iff (!rst_n || clear) add_valid && !(take_valid && take_slot == add_slot)
                   |-> slot_accum[add_slot] && state_of(
      add_slot, add_pos
  ) == POS_EMPTY)
  else $error("%m: position %0d of slot %0d starts adding while not empty", add_pos, add_slot);

  a_take_free :
  assert property (@(posedge clk) disable iff (!rst_n || clear) take_valid |-> !slot_busy[take_slot])
  else $error("%m: slot %0d taken while busy", take_slot);

  a_write_adding :
  assert property (@(posedge clk) disable iff (!rst_n || clear) engine_add_valid |-> state_of(
      engine_add_slot, engine_add_pos
  ) == POS_ADDING && adder[engine_add_slot][engine_add_pos] == engine_add_line)
  else
    $error(
        "%m: beat of line %0d written to position %0d of slot %0d, which that line is not adding",
        engine_add_line,
        engine_add_pos,
        engine_add_slot
    );

  // WHOLE COPIES
  // A copy whose add wrote a word of its slot is never reported as not received while the
  // slot accumulates. Only a freeze or close stops an add part-way.
  for (genvar l = 0; l < 3; l++) begin : g_whole
    logic [1:0] slot;
    logic [5:0] pos;
    assign slot = evt_slot[2*l+:2];
    assign pos  = evt_pos[6*l+:6];

    a_whole_copy :
    assert property (@(posedge clk) disable iff (!rst_n || clear) evt_valid[l] && !evt_resolve[l] &&
                     state_of(
        slot, pos
    ) == POS_ADDING && adder[slot][pos] == 2'(l) && written[slot][pos] |-> !slot_accum[slot])
    else
      $error(
          "%m: copy of line %0d at position %0d of slot %0d dropped after its add wrote to the slot",
          l,
          pos,
          slot
      );
  end

  // DROPPED COPIES
  // A copy that is overrun before its first step leaves its position at once: the drop
  // reaches an accumulating slot only while that line adds the position and before any of
  // its words were written, and the position is empty in the next cycle. A record waits
  // at most 8 cycles for its drop, one per cycle and ring.
  logic [3:0] due_age[3][8];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int l = 0; l < 3; l++) begin
        for (int i = 0; i < 8; i++) due_age[l][i] <= '0;
      end
    end else begin
      for (int l = 0; l < 3; l++) begin
        for (int i = 0; i < 8; i++) begin
          if (clear || !drop_due[l*8+i]) due_age[l][i] <= '0;
          else if (due_age[l][i] != 4'hf) due_age[l][i] <= due_age[l][i] + 4'd1;
        end
      end
    end
  end

  for (genvar l = 0; l < 3; l++) begin : g_drop
    logic [1:0] slot;
    logic [5:0] pos;
    assign slot = drop_slot[2*l+:2];
    assign pos  = drop_pos[6*l+:6];

    a_drop_unwritten :
    assert property (@(posedge clk) disable iff (!rst_n || clear) drop_valid[l] && slot_accum[slot]
                     |-> state_of(
        slot, pos
    ) == POS_ADDING && adder[slot][pos] == 2'(l) && !written[slot][pos])
    else
      $error(
          "%m: drop of line %0d at position %0d of slot %0d, which it is not adding or already wrote",
          l,
          pos,
          slot
      );

    logic dropped_q;
    logic [1:0] slot_q;
    logic [5:0] pos_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        dropped_q <= 1'b0;
        slot_q <= '0;
        pos_q <= '0;
      end else begin
        dropped_q <= drop_valid[l] && slot_accum[slot] && !clear;
        slot_q <= slot;
        pos_q <= pos;
      end
    end

    a_drop_empty :
    assert property (@(posedge clk) disable iff (!rst_n || clear) dropped_q |-> state_of(
        slot_q, pos_q
    ) == POS_EMPTY)
    else
      $error(
          "%m: dropped position %0d of slot %0d of line %0d is in state %0d after the drop",
          pos_q,
          slot_q,
          l,
          state_of(
              slot_q, pos_q
          )
      );

    for (genvar i = 0; i < 8; i++) begin : g_entry
      a_drop_prompt :
      assert property (@(posedge clk) disable iff (!rst_n || clear) due_age[l][i] < 4'd8)
      else $error("%m: record %0d of line %0d waits for its drop", i, l);
    end
  end

  // QUEUES THAT MUST NOT FILL
  a_hdr_queue :
  assert property (@(posedge clk) disable iff (!rst_n || clear) (rx_hdr_valid & hdr_queue_full) == '0)
  else $error("%m: header record lost to a full queue");

  a_fc_queue :
  assert property (@(posedge clk) disable iff (!rst_n || clear) (rx_fc_valid & fc_queue_full) == '0)
  else $error("%m: frame check lost to a full queue");

  a_copy_queue :
  assert property (@(posedge clk) disable iff (!rst_n || clear) (copy_push & copy_queue_full) == '0)
  else $error("%m: copy request lost to a full queue");

  // JOBS AND SLOT PORTS
  a_job_once :
  assert property (@(posedge clk) disable iff (!rst_n || clear) syn_job_valid |-> !job_open[syn_job_slot])
  else $error("%m: second job for slot %0d", syn_job_slot);

  a_fix_read_slot :
  assert property (@(posedge clk) disable iff (!rst_n || clear) fix_syn_rd_valid |-> job_open[fix_syn_rd_slot] && !slot_accum[fix_syn_rd_slot])
  else $error("%m: hfh_fix reads slot %0d with no job", fix_syn_rd_slot);

  a_kes_read_slot :
  assert property (@(posedge clk) disable iff (!rst_n || clear) kes_syn_rd_valid |-> job_open[kes_syn_rd_slot] && !slot_accum[kes_syn_rd_slot])
  else $error("%m: hfh_kes reads slot %0d with no job", kes_syn_rd_slot);

  a_kes_write_slot :
  assert property (@(posedge clk) disable iff (!rst_n || clear) kes_syn_wr_valid |-> job_open[kes_syn_wr_slot] && !slot_accum[kes_syn_wr_slot])
  else $error("%m: hfh_kes writes slot %0d with no job", kes_syn_wr_slot);

  a_one_user :
  assert property (@(posedge clk) disable iff (!rst_n || clear) !(fix_syn_rd_valid && kes_syn_rd_valid && fix_syn_rd_slot == kes_syn_rd_slot) && !(fix_syn_rd_valid && kes_syn_wr_valid && fix_syn_rd_slot == kes_syn_wr_slot))
  else $error("%m: hfh_fix and hfh_kes use slot %0d in one cycle", fix_syn_rd_slot);

  a_kes_same_word :
  assert property (@(posedge clk) disable iff (!rst_n || clear) !(kes_syn_rd_valid && kes_syn_wr_valid && kes_syn_rd_slot == kes_syn_wr_slot && kes_syn_rd_word == kes_syn_wr_word))
  else $error("%m: hfh_kes reads and writes one word in one cycle");

  // SUSPECT ROW HANDSHAKE
  a_sus_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(sus_wr_valid))
  else $error("%m: sus_wr_valid unknown");

  a_sus_hold :
  assert property (@(posedge clk) disable iff (!rst_n || clear) sus_wr_valid && !sus_wr_ready |=> sus_wr_valid && $stable(
      {sus_wr_row, sus_wr_data, sus_wr_last}
  ))
  else $error("%m: suspect beat changed before it was taken");

endmodule

bind hfh_syn hfh_syn_chk u_hfh_syn_chk (
    .clk(clk),
    .rst_n(rst_n),
    .clear(clear),
    .rx_hdr_valid(rx_hdr_valid),
    .rx_fc_valid(rx_fc_valid),
    .hdr_queue_full({
      g_line[2].u_ring.u_queues.hq_full,
      g_line[1].u_ring.u_queues.hq_full,
      g_line[0].u_ring.u_queues.hq_full
    }),
    .fc_queue_full({
      g_line[2].u_ring.u_queues.fq_full,
      g_line[1].u_ring.u_queues.fq_full,
      g_line[0].u_ring.u_queues.fq_full
    }),
    .copy_push(u_slots.copy_push),
    .copy_queue_full({u_slots.g_copy[2].full, u_slots.g_copy[1].full, u_slots.g_copy[0].full}),
    .add_valid(add_valid),
    .add_slot(add_slot),
    .add_pos(add_pos),
    .add_line(add_line),
    .take_valid(take_valid),
    .take_slot(take_slot),
    .slot_busy(slot_busy),
    .slot_accum(slot_accum),
    .pos_state(pos_state),
    .engine_add_valid(engine_add_valid),
    .engine_add_line(engine_add_line),
    .engine_add_slot(engine_add_slot),
    .engine_add_pos(engine_add_pos),
    .evt_valid(evt_valid),
    .evt_slot(evt_slot),
    .evt_pos(evt_pos),
    .evt_resolve(evt_resolve),
    .drop_valid(drop_valid),
    .drop_slot(drop_slot),
    .drop_pos(drop_pos),
    .drop_due({g_line[2].u_ring.drop_due, g_line[1].u_ring.drop_due, g_line[0].u_ring.drop_due}),
    .syn_job_valid(syn_job_valid),
    .syn_job_slot(syn_job_slot),
    .fix_slot_done_valid(fix_slot_done_valid),
    .fix_slot_done_slot(fix_slot_done_slot),
    .fix_syn_rd_valid(fix_syn_rd_valid),
    .fix_syn_rd_slot(fix_syn_rd_slot),
    .kes_syn_rd_valid(kes_syn_rd_valid),
    .kes_syn_rd_slot(kes_syn_rd_slot),
    .kes_syn_rd_word(kes_syn_rd_word),
    .kes_syn_wr_valid(kes_syn_wr_valid),
    .kes_syn_wr_slot(kes_syn_wr_slot),
    .kes_syn_wr_word(kes_syn_wr_word),
    .sus_wr_valid(sus_wr_valid),
    .sus_wr_ready(sus_wr_ready),
    .sus_wr_row(sus_wr_row),
    .sus_wr_data(sus_wr_data),
    .sus_wr_last(sus_wr_last)
);
