// Position states, skip marks and suspect rows of the four slots.

module hfh_syn_table (
    clk,
    rst_n,
    clear,
    slot_accum,
    slot_open,
    slot_used,
    slot_take,
    slot_release,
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
    copy_push,
    copy_word,
    row_done_valid,
    row_done_row,
    row_done_stored,
    row_done_usable,
    pos_state,
    pos_skip,
    pos_arriving,
    row_pos,
    row_pending,
    row_stored,
    row_usable
);

  `include "hfh_defs.vh"
  `include "hfh_fec_defs.vh"

  localparam LINES = 3;
  localparam ENTRY_W = 3;
  localparam SLOT_W = HFH_SLOT_W;
  localparam POS_W = HFH_FEC_POS_W;
  localparam POSITIONS = HFH_FEC_POSITIONS;
  localparam ROWS = HFH_FEC_SUS_PER_SLOT;
  localparam COPY_W = ENTRY_W + HFH_SUS_ROW_W + 1;

  // Position states
  localparam STATE_W = 2;
  localparam [STATE_W-1:0] POS_EMPTY = 2'd0;
  localparam [STATE_W-1:0] POS_ADDING = 2'd1;
  localparam [STATE_W-1:0] POS_IN = 2'd2;
  localparam [STATE_W-1:0] POS_SUSPECT = 2'd3;

  input wire clk;
  input wire rst_n;
  input wire clear;

  input wire [HFH_SLOTS-1:0] slot_accum;
  input wire [HFH_SLOTS-1:0] slot_open;  // accumulating or waiting
  input wire [HFH_SLOTS-1:0] slot_used;  // not free
  input wire [HFH_SLOTS-1:0] slot_take;
  input wire [HFH_SLOTS-1:0] slot_release;  // every row returned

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

  input wire [LINES-1:0] copy_push;
  input wire [LINES*COPY_W-1:0] copy_word;

  input wire row_done_valid;
  input wire [HFH_SUS_ROW_W-1:0] row_done_row;
  input wire row_done_stored;
  input wire row_done_usable;

  output wire [HFH_SLOTS*POSITIONS*STATE_W-1:0] pos_state;
  output wire [HFH_SLOTS*POSITIONS-1:0] pos_skip;
  output reg [HFH_SLOTS*POSITIONS-1:0] pos_arriving;  // good copies resolved this cycle
  output wire [HFH_SLOTS*ROWS*POS_W-1:0] row_pos;
  output wire [HFH_SLOTS*ROWS-1:0] row_pending;
  output wire [HFH_SLOTS*ROWS-1:0] row_stored;
  output wire [HFH_SLOTS*ROWS-1:0] row_usable;

  reg [POSITIONS*STATE_W-1:0] pstate[0:HFH_SLOTS-1];
  reg [POSITIONS-1:0] skip[0:HFH_SLOTS-1];
  reg [ROWS*POS_W-1:0] rpos[0:HFH_SLOTS-1];
  reg [ROWS-1:0] pending[0:HFH_SLOTS-1];
  reg [ROWS-1:0] stored[0:HFH_SLOTS-1];
  reg [ROWS-1:0] usable[0:HFH_SLOTS-1];

  genvar gs;
  generate
    for (gs = 0; gs < HFH_SLOTS; gs = gs + 1) begin : g_out
      assign pos_state[gs*POSITIONS*STATE_W+:POSITIONS*STATE_W] = pstate[gs];
      assign pos_skip[gs*POSITIONS+:POSITIONS] = skip[gs];
      assign row_pos[gs*ROWS*POS_W+:ROWS*POS_W] = rpos[gs];
      assign row_pending[gs*ROWS+:ROWS] = pending[gs];
      assign row_stored[gs*ROWS+:ROWS] = stored[gs];
      assign row_usable[gs*ROWS+:ROWS] = usable[gs];
    end
  endgenerate

  // WRITE ENABLES
  // The slot, position and row of every source are decoded once, and every entry of the
  // position and row tables ANDs its own bits.
  reg [HFH_SLOTS-1:0] add_slot_hot;
  reg [POSITIONS-1:0] add_pos_hot;
  reg [LINES*HFH_SLOTS-1:0] evt_slot_hot;
  reg [LINES*POSITIONS-1:0] evt_pos_hot;
  reg [LINES*HFH_SLOTS-1:0] drop_slot_hot;
  reg [LINES*POSITIONS-1:0] drop_pos_hot;
  reg [LINES-1:0] drop_en;
  reg [LINES-1:0] evt_state_en;
  reg [LINES-1:0] evt_skip_en;
  reg [LINES*HFH_SLOTS*ROWS-1:0] copy_row_hot;
  reg [HFH_SLOTS*ROWS-1:0] done_row_hot;
  reg [SLOT_W-1:0] line_slot;

  always @* begin : write_enables
    integer l;
    add_slot_hot = {{(HFH_SLOTS - 1) {1'b0}}, 1'b1} << add_slot;
    add_pos_hot  = {{(POSITIONS - 1) {1'b0}}, add_valid} << add_pos;
    for (l = 0; l < LINES; l = l + 1) begin
      line_slot = drop_slot[l*SLOT_W+:SLOT_W];
      drop_slot_hot[l*HFH_SLOTS+:HFH_SLOTS] = {{(HFH_SLOTS - 1) {1'b0}}, 1'b1} << line_slot;
      drop_pos_hot[l*POSITIONS+:POSITIONS] =
          {{(POSITIONS - 1) {1'b0}}, 1'b1} << drop_pos[l*POS_W+:POS_W];
      drop_en[l] = drop_valid[l] & slot_accum[line_slot];
      line_slot = evt_slot[l*SLOT_W+:SLOT_W];
      evt_slot_hot[l*HFH_SLOTS+:HFH_SLOTS] = {{(HFH_SLOTS - 1) {1'b0}}, 1'b1} << line_slot;
      evt_pos_hot[l*POSITIONS+:POSITIONS] =
          {{(POSITIONS - 1) {1'b0}}, 1'b1} << evt_pos[l*POS_W+:POS_W];
      evt_state_en[l] = evt_valid[l] & evt_resolve[l] & slot_open[line_slot];
      evt_skip_en[l] = evt_valid[l] & slot_used[line_slot] & ~evt_bad[l];
      copy_row_hot[l*HFH_SLOTS*ROWS+:HFH_SLOTS*ROWS] =
          {{(HFH_SLOTS * ROWS - 1) {1'b0}}, copy_push[l] & ~copy_word[l*COPY_W]} <<
          copy_word[l*COPY_W+1+:HFH_SUS_ROW_W];
    end
    done_row_hot = {{(HFH_SLOTS * ROWS - 1) {1'b0}}, row_done_valid} << row_done_row;
  end

  // NEXT POSITION STATES
  // Later sources win: a drop, an add, the line events, then a take, which empties the
  // slot and keeps only the add of the taking copy. A drop only leaves an adding position
  // of an accumulating slot, because a frozen slot erases its adding positions anyway.
  reg [POSITIONS*STATE_W-1:0] pstate_next[0:HFH_SLOTS-1];
  reg [POSITIONS-1:0] skip_next[0:HFH_SLOTS-1];
  reg [STATE_W-1:0] ps_next;

  always @* begin : position_next
    integer l;
    integer p;
    integer s;
    for (s = 0; s < HFH_SLOTS; s = s + 1) begin
      skip_next[s] = skip[s];
      pos_arriving[s*POSITIONS+:POSITIONS] = {POSITIONS{1'b0}};
      for (l = 0; l < LINES; l = l + 1) begin
        skip_next[s] = skip_next[s] | (evt_pos_hot[l*POSITIONS+:POSITIONS] &
            {POSITIONS{evt_skip_en[l] & evt_slot_hot[l*HFH_SLOTS+s]}});
        pos_arriving[s*POSITIONS+:POSITIONS] = pos_arriving[s*POSITIONS+:POSITIONS] |
            (evt_pos_hot[l*POSITIONS+:POSITIONS] & {POSITIONS{
            evt_valid[l] & evt_resolve[l] & ~evt_bad[l] & evt_slot_hot[l*HFH_SLOTS+s]}});
      end
      if (slot_take[s]) skip_next[s] = {POSITIONS{1'b0}};
      for (p = 0; p < POSITIONS; p = p + 1) begin
        ps_next = pstate[s][p*STATE_W+:STATE_W];
        for (l = 0; l < LINES; l = l + 1) begin
          if (drop_en[l] & drop_slot_hot[l*HFH_SLOTS+s] & drop_pos_hot[l*POSITIONS+p] &
              (ps_next == POS_ADDING)) begin
            ps_next = POS_EMPTY;
          end
        end
        if (add_slot_hot[s] & add_pos_hot[p]) ps_next = POS_ADDING;
        for (l = 0; l < LINES; l = l + 1) begin
          if (evt_state_en[l] & evt_slot_hot[l*HFH_SLOTS+s] & evt_pos_hot[l*POSITIONS+p]) begin
            ps_next = evt_bad[l] ? POS_SUSPECT : POS_IN;
          end
        end
        if (slot_take[s]) ps_next = add_pos_hot[p] ? POS_ADDING : POS_EMPTY;
        pstate_next[s][p*STATE_W+:STATE_W] = ps_next;
      end
    end
  end

  // NEXT ROW STATES
  reg [ROWS*POS_W-1:0] rpos_next[0:HFH_SLOTS-1];
  reg [ROWS-1:0] pending_next[0:HFH_SLOTS-1];
  reg [ROWS-1:0] stored_next[0:HFH_SLOTS-1];
  reg [ROWS-1:0] usable_next[0:HFH_SLOTS-1];

  always @* begin : row_next
    integer l;
    integer r;
    integer s;
    for (s = 0; s < HFH_SLOTS; s = s + 1) begin
      rpos_next[s] = rpos[s];
      pending_next[s] = pending[s];
      stored_next[s] = stored[s];
      usable_next[s] = usable[s];
      for (r = 0; r < ROWS; r = r + 1) begin
        for (l = 0; l < LINES; l = l + 1) begin
          if (copy_row_hot[l*HFH_SLOTS*ROWS+s*ROWS+r]) begin
            pending_next[s][r] = 1'b1;
            rpos_next[s][r*POS_W+:POS_W] = evt_pos[l*POS_W+:POS_W];
          end
        end
        if (done_row_hot[s*ROWS+r]) begin
          pending_next[s][r] = 1'b0;
          stored_next[s][r]  = row_done_stored;
          usable_next[s][r]  = row_done_usable;
        end
      end
      if (slot_take[s]) begin
        pending_next[s] = {ROWS{1'b0}};
        usable_next[s]  = {ROWS{1'b0}};
      end
      if (slot_release[s]) stored_next[s] = {ROWS{1'b0}};
    end
  end

  // REGISTERS
  always @(posedge clk or negedge rst_n) begin : table_regs
    integer s;
    if (!rst_n) begin
      for (s = 0; s < HFH_SLOTS; s = s + 1) begin
        pstate[s] <= {(POSITIONS * STATE_W) {1'b0}};
        skip[s] <= {POSITIONS{1'b0}};
        rpos[s] <= {(ROWS * POS_W) {1'b0}};
        pending[s] <= {ROWS{1'b0}};
        stored[s] <= {ROWS{1'b0}};
        usable[s] <= {ROWS{1'b0}};
      end
    end else if (clear) begin
      for (s = 0; s < HFH_SLOTS; s = s + 1) begin
        pstate[s] <= {(POSITIONS * STATE_W) {1'b0}};
        skip[s] <= {POSITIONS{1'b0}};
        pending[s] <= {ROWS{1'b0}};
        stored[s] <= {ROWS{1'b0}};
        usable[s] <= {ROWS{1'b0}};
      end
    end else begin
      for (s = 0; s < HFH_SLOTS; s = s + 1) begin
        pstate[s] <= pstate_next[s];
        skip[s] <= skip_next[s];
        rpos[s] <= rpos_next[s];
        pending[s] <= pending_next[s];
        stored[s] <= stored_next[s];
        usable[s] <= usable_next[s];
      end
    end
  end

endmodule
