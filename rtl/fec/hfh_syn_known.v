// First and end sequences of the known data positions of the live blocks, and the neighbour compare.

module hfh_syn_known (
    clk,
    rst_n,
    clear,
    slot_take,
    slot_busy,
    slot_channel,
    slot_k,
    cmp_channel,
    cmp_first,
    cmp_end,
    hit_valid,
    hit_slot,
    hit_pos,
    wr_valid,
    wr_slot,
    wr_pos,
    wr_first,
    wr_end
);

  `include "hfh_defs.vh"

  localparam SLOT_W = HFH_SLOT_W;
  localparam POS_W = HFH_FEC_POS_W;
  localparam POSITIONS = 64;
  localparam TAG_W = 32;  // low sequence bits, exact within one block's span
  localparam KN_W = HFH_FEC_KN_W;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire [HFH_SLOTS-1:0] slot_take;
  input wire [HFH_SLOTS-1:0] slot_busy;
  input wire [HFH_SLOTS*HFH_CH_W-1:0] slot_channel;
  input wire [HFH_SLOTS*KN_W-1:0] slot_k;
  input wire [HFH_CH_W-1:0] cmp_channel;
  input wire [TAG_W-1:0] cmp_first;
  input wire [TAG_W-1:0] cmp_end;
  output reg hit_valid;
  output reg [SLOT_W-1:0] hit_slot;
  output reg [POS_W-1:0] hit_pos;
  input wire wr_valid;
  input wire [SLOT_W-1:0] wr_slot;
  input wire [POS_W-1:0] wr_pos;
  input wire [TAG_W-1:0] wr_first;
  input wire [TAG_W-1:0] wr_end;

  reg [POSITIONS-1:0] known[0:HFH_SLOTS-1];
  reg [TAG_W-1:0] first_tag[0:HFH_SLOTS*POSITIONS-1];
  reg [TAG_W-1:0] end_tag[0:HFH_SLOTS*POSITIONS-1];


  // NEIGHBOUR COMPARE
  // s equal to the end of p places the copy at p + 1, s + c equal to the start of p at
  // p - 1. The sequences of live blocks never repeat, so at most one entry of each kind
  // matches and the hit is encoded with OR trees instead of a priority chain.
  reg [HFH_SLOTS*POSITIONS-1:0] next_hit;
  reg [HFH_SLOTS*POSITIONS-1:0] prev_hit;
  reg [KN_W-1:0] k_of;
  reg slot_match;
  reg [SLOT_W-1:0] next_slot;
  reg [POS_W-1:0] next_pos;
  reg [SLOT_W-1:0] prev_slot;
  reg [POS_W-1:0] prev_pos;

  always @* begin : neighbour_compare
    integer p;
    integer s;
    for (s = 0; s < HFH_SLOTS; s = s + 1) begin
      k_of = slot_k[s*KN_W+:KN_W];
      slot_match = slot_busy[s] & (slot_channel[s*HFH_CH_W+:HFH_CH_W] == cmp_channel);
      for (p = 0; p < POSITIONS; p = p + 1) begin
        next_hit[s*POSITIONS+p] = slot_match & known[s][p] &
            (end_tag[s*POSITIONS+p] == cmp_first) & (p + 1 < k_of);
        prev_hit[s*POSITIONS+p] = slot_match & known[s][p] &
            (first_tag[s*POSITIONS+p] == cmp_end) & (p > 0);
      end
    end
    next_slot = {SLOT_W{1'b0}};
    next_pos  = {POS_W{1'b0}};
    prev_slot = {SLOT_W{1'b0}};
    prev_pos  = {POS_W{1'b0}};
    for (s = 0; s < HFH_SLOTS; s = s + 1) begin
      for (p = 0; p < POSITIONS; p = p + 1) begin
        next_slot = next_slot | (s[SLOT_W-1:0] & {SLOT_W{next_hit[s*POSITIONS+p]}});
        next_pos  = next_pos | (p[POS_W-1:0] + 6'd1) & {POS_W{next_hit[s*POSITIONS+p]}};
        prev_slot = prev_slot | (s[SLOT_W-1:0] & {SLOT_W{prev_hit[s*POSITIONS+p]}});
        prev_pos  = prev_pos | (p[POS_W-1:0] - 6'd1) & {POS_W{prev_hit[s*POSITIONS+p]}};
      end
    end
    hit_valid = (|next_hit) | (|prev_hit);
    hit_slot  = (|next_hit) ? next_slot : prev_slot;
    hit_pos   = (|next_hit) ? next_pos : prev_pos;
  end

  // TABLE
  // The tags are data behind the known bits, so they have no reset.
  always @(posedge clk or negedge rst_n) begin : known_bits
    integer s;
    if (!rst_n) begin
      for (s = 0; s < HFH_SLOTS; s = s + 1) begin
        known[s] <= {POSITIONS{1'b0}};
      end
    end else if (clear) begin
      for (s = 0; s < HFH_SLOTS; s = s + 1) begin
        known[s] <= {POSITIONS{1'b0}};
      end
    end else begin
      for (s = 0; s < HFH_SLOTS; s = s + 1) begin
        if (slot_take[s]) begin
          known[s] <= {POSITIONS{1'b0}};
        end
      end
      if (wr_valid) begin
        known[wr_slot][wr_pos] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (wr_valid & ~clear) begin
      first_tag[{wr_slot, wr_pos}] <= wr_first;
      end_tag[{wr_slot, wr_pos}]   <= wr_end;
    end
  end

endmodule
