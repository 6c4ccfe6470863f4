// Candidate block and position of a stage-2 header, with the tracker update it implies.

module hfh_syn_candidate (
    radio,
    channel,
    seq,
    fec,
    trk_valid,
    trk_seq_valid,
    trk_kn,
    trk_block,
    trk_pos,
    trk_seq,
    trk_k,
    trk_n,
    fin_known,
    fin_last,
    refused,
    refused_block,
    known_hit_valid,
    known_hit_slot,
    known_hit_pos,
    slot_busy,
    slot_channel,
    slot_block,
    slot_k,
    slot_n,
    cand,
    cand_block,
    cand_pos,
    cand_k,
    cand_n,
    cand_found,
    cand_slot,
    cand_discard,
    next_write,
    next_block,
    next_pos,
    next_seq_valid,
    next_kn,
    next_k,
    next_n,
    keep_seq
);

  `include "hfh_defs.vh"

  localparam SLOT_W = HFH_SLOT_W;
  localparam POS_W = HFH_FEC_POS_W;
  localparam BLK_W = HFH_FEC_BLK_W;
  localparam KN_W = HFH_FEC_KN_W;

  // FEC field of the R header record
  localparam FEC_TYPE = 31;
  localparam FEC_POS = 25;
  localparam FEC_K = 18;
  localparam FEC_N = 11;
  localparam FEC_BLOCK = 3;

  input wire radio;
  input wire [HFH_CH_W-1:0] channel;
  input wire [HFH_SEQ_W-1:0] seq;
  input wire [31:0] fec;

  // Tracker and finished block of the channel
  input wire trk_valid;
  input wire trk_seq_valid;
  input wire trk_kn;
  input wire [BLK_W-1:0] trk_block;
  input wire [POS_W-1:0] trk_pos;
  input wire [HFH_SEQ_W-1:0] trk_seq;
  input wire [KN_W-1:0] trk_k;
  input wire [KN_W-1:0] trk_n;
  input wire fin_known;
  input wire [BLK_W-1:0] fin_last;
  input wire refused;
  input wire [BLK_W-1:0] refused_block;

  input wire known_hit_valid;
  input wire [SLOT_W-1:0] known_hit_slot;
  input wire [POS_W-1:0] known_hit_pos;

  input wire [HFH_SLOTS-1:0] slot_busy;
  input wire [HFH_SLOTS*HFH_CH_W-1:0] slot_channel;
  input wire [HFH_SLOTS*BLK_W-1:0] slot_block;
  input wire [HFH_SLOTS*KN_W-1:0] slot_k;
  input wire [HFH_SLOTS*KN_W-1:0] slot_n;

  output reg cand;
  output reg [BLK_W-1:0] cand_block;
  output reg [POS_W-1:0] cand_pos;
  output reg [KN_W-1:0] cand_k;
  output reg [KN_W-1:0] cand_n;
  output reg cand_found;
  output reg [SLOT_W-1:0] cand_slot;
  output wire cand_discard;

  // Tracker write
  output reg next_write;
  output reg [BLK_W-1:0] next_block;
  output reg [POS_W-1:0] next_pos;
  output reg next_seq_valid;
  output reg next_kn;
  output reg [KN_W-1:0] next_k;
  output reg [KN_W-1:0] next_n;
  output reg keep_seq;

  function automatic ahead;
    input [BLK_W-1:0] later;
    input [BLK_W-1:0] earlier;
    reg [BLK_W-1:0] diff;
    begin
      diff  = later - earlier;
      ahead = (diff != {BLK_W{1'b0}}) & ~diff[BLK_W-1];
    end
  endfunction

  // R HEADER FIELDS
  wire [POS_W-1:0] r_pos;
  wire [KN_W-1:0] r_k;
  wire [KN_W-1:0] r_n;
  wire [BLK_W-1:0] r_block;
  wire r_parity;
  wire r_usable;

  assign r_pos = fec[FEC_POS+:POS_W];
  assign r_k = fec[FEC_K+:KN_W];
  assign r_n = fec[FEC_N+:KN_W];
  assign r_block = fec[FEC_BLOCK+:BLK_W];
  assign r_parity = fec[FEC_TYPE];
  assign r_usable = radio & (fec != 32'd0);

  // CANDIDATE
  reg by_hit;
  reg [POS_W:0] over;
  reg tracker_hit;
  reg [POS_W:0] step_pos;
  reg behind;

  always @* begin : candidate
    integer s;
    cand = 1'b0;
    by_hit = 1'b0;
    cand_block = trk_block;
    cand_pos = trk_pos;
    cand_k = trk_k;
    cand_n = trk_n;
    next_write = 1'b0;
    next_block = trk_block;
    next_pos = trk_pos;
    next_seq_valid = 1'b1;
    next_kn = 1'b1;
    keep_seq = 1'b0;
    over = {1'b0, trk_pos} - {1'b0, r_k[POS_W-1:0]};
    next_k = trk_k;
    next_n = trk_n;
    tracker_hit = trk_valid & trk_seq_valid & (seq == trk_seq);
    step_pos = {1'b0, trk_pos} + 7'd1;
    behind = 1'b0;

    if (radio) begin
      if (r_usable) begin
        cand = 1'b1;
        cand_block = r_block;
        cand_pos = r_pos;
        cand_k = r_k;
        cand_n = r_n;
        next_k = r_k;
        next_n = r_n;
        if (r_parity) begin
          // Parity leaves the tracker at the next block with its sequence unknown.
          behind = ~trk_valid | ahead(r_block + 8'd1, trk_block);
          next_block = r_block + 8'd1;
          next_pos = {POS_W{1'b0}};
          next_seq_valid = 1'b0;
          next_kn = 1'b0;
        end else begin
          step_pos = {1'b0, r_pos} + 7'd1;
          behind = ~trk_valid | ahead(r_block, trk_block) |
              ((r_block == trk_block) & (step_pos > {1'b0, trk_pos}));
          if (step_pos == r_k) begin
            next_block = r_block + 8'd1;
            next_pos   = {POS_W{1'b0}};
            next_kn    = 1'b0;
          end else begin
            next_block = r_block;
            next_pos   = step_pos[POS_W-1:0];
          end
        end
        next_write = behind;

        // An R header of the tracker's block behind it gives k and n. A tracker that has
        // run past k is in the next block.
        if (!behind & (r_block == trk_block) & ~trk_kn) begin
          next_write = 1'b1;
          keep_seq = 1'b1;
          next_seq_valid = trk_seq_valid;
          next_block = trk_block;
          next_pos = trk_pos;
          if (!over[POS_W]) begin
            next_block = trk_block + 8'd1;
            next_pos   = over[POS_W-1:0];
            next_kn    = 1'b0;
          end
        end
      end
    end else if (tracker_hit) begin
      // Without k and n of its block the tracker only counts positions.
      cand = trk_kn;
      next_write = 1'b1;
      next_kn = trk_kn;
      if (trk_kn & (step_pos == trk_k)) begin
        next_block = trk_block + 8'd1;
        next_pos   = {POS_W{1'b0}};
        next_kn    = 1'b0;
      end else begin
        next_pos = step_pos[POS_W-1:0];
      end
    end else if (known_hit_valid) begin
      cand = 1'b1;
      by_hit = 1'b1;
      cand_block = slot_block[known_hit_slot*BLK_W+:BLK_W];
      cand_pos = known_hit_pos;
      cand_k = slot_k[known_hit_slot*KN_W+:KN_W];
      cand_n = slot_n[known_hit_slot*KN_W+:KN_W];
    end

    // Slot of the candidate block
    cand_found = by_hit;
    cand_slot  = known_hit_slot;
    if (!by_hit) begin
      for (s = HFH_SLOTS - 1; s >= 0; s = s - 1) begin
        if (slot_busy[s] & (slot_channel[s*HFH_CH_W+:HFH_CH_W] == channel) &
            (slot_block[s*BLK_W+:BLK_W] == cand_block)) begin
          cand_found = 1'b1;
          cand_slot  = s[SLOT_W-1:0];
        end
      end
    end
  end

  // A block that is finished or was refused a slot takes no more copies.
  assign cand_discard = (fin_known & ~ahead(
      cand_block, fin_last
  )) | (refused & (refused_block == cand_block));

endmodule
