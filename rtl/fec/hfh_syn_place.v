// Placement of line copies at block positions: tracker, slot lookup and the locator powers.

module hfh_syn_place (
    clk,
    rst_n,
    clear,
    req_valid,
    req_ready,
    req_entry,
    req_kind,
    req_channel,
    req_seq,
    req_count,
    req_fec,
    dec_valid,
    dec_line,
    dec_entry,
    dec_placed,
    dec_added,
    dec_slot,
    dec_pos,
    dec_epoch,
    dec_m,
    dec_bm,
    csr_chan_fec,
    csr_fec_b,
    chan_clear_valid,
    chan_clear_channel,
    fin_valid,
    fin_channel,
    fin_block,
    slot_busy,
    slot_take,
    slot_accum,
    slot_channel,
    slot_block,
    slot_k,
    slot_n,
    slot_b,
    slot_epoch,
    pos_state,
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
    add_line,
    rblk_valid,
    rblk_channel,
    rblk_block,
    shortage
);

  `include "hfh_defs.vh"

  localparam LINES = 3;
  localparam LINE_W = 2;
  localparam [LINE_W-1:0] LINE_R = 2'd2;
  localparam ENTRY_W = 3;
  localparam SLOT_W = HFH_SLOT_W;
  localparam POS_W = HFH_FEC_POS_W;
  localparam BLK_W = HFH_FEC_BLK_W;
  localparam KN_W = HFH_FEC_KN_W;
  localparam POSITIONS = 64;
  localparam TAG_W = 32;
  localparam EPOCH_W = 4;
  localparam CHANNELS = HFH_CHANNELS;
  localparam STATE_W = 2;
  localparam [STATE_W-1:0] POS_EMPTY = 2'd0;

  input wire clk;
  input wire rst_n;
  input wire clear;

  input wire [LINES-1:0] req_valid;
  output reg [LINES-1:0] req_ready;
  input wire [LINES*ENTRY_W-1:0] req_entry;
  input wire [LINES*HFH_KIND_W-1:0] req_kind;
  input wire [LINES*HFH_CH_W-1:0] req_channel;
  input wire [LINES*HFH_SEQ_W-1:0] req_seq;
  input wire [LINES*HFH_CNT_W-1:0] req_count;
  input wire [LINES*32-1:0] req_fec;

  output reg dec_valid;
  output reg [LINE_W-1:0] dec_line;
  output reg [ENTRY_W-1:0] dec_entry;
  output reg dec_placed;
  output reg dec_added;
  output reg [SLOT_W-1:0] dec_slot;
  output reg [POS_W-1:0] dec_pos;
  output reg [EPOCH_W-1:0] dec_epoch;
  output reg [POS_W-1:0] dec_m;  // n - 1 - p
  output reg [13:0] dec_bm;  // b (n - 1 - p)

  input wire [CHANNELS-1:0] csr_chan_fec;
  input wire [7:0] csr_fec_b;
  input wire chan_clear_valid;
  input wire [HFH_CH_W-1:0] chan_clear_channel;
  input wire fin_valid;
  input wire [HFH_CH_W-1:0] fin_channel;
  input wire [BLK_W-1:0] fin_block;

  input wire [HFH_SLOTS-1:0] slot_busy;
  input wire [HFH_SLOTS-1:0] slot_take;
  input wire [HFH_SLOTS-1:0] slot_accum;
  input wire [HFH_SLOTS*HFH_CH_W-1:0] slot_channel;
  input wire [HFH_SLOTS*BLK_W-1:0] slot_block;
  input wire [HFH_SLOTS*KN_W-1:0] slot_k;
  input wire [HFH_SLOTS*KN_W-1:0] slot_n;
  input wire [HFH_SLOTS*8-1:0] slot_b;
  input wire [HFH_SLOTS*EPOCH_W-1:0] slot_epoch;
  input wire [HFH_SLOTS*POSITIONS*STATE_W-1:0] pos_state;

  output wire take_valid;
  output wire [SLOT_W-1:0] take_slot;
  output wire [HFH_CH_W-1:0] take_channel;
  output wire [BLK_W-1:0] take_block;
  output wire [KN_W-1:0] take_k;
  output wire [KN_W-1:0] take_n;
  output wire [7:0] take_b;
  output wire add_valid;
  output wire [SLOT_W-1:0] add_slot;
  output wire [POS_W-1:0] add_pos;
  output wire [LINE_W-1:0] add_line;
  output reg rblk_valid;
  output reg [HFH_CH_W-1:0] rblk_channel;
  output reg [BLK_W-1:0] rblk_block;

  output reg shortage;


  // CHANNEL TABLES
  reg [CHANNELS-1:0] trk_valid;
  reg [CHANNELS-1:0] trk_seq_valid;
  reg [CHANNELS-1:0] trk_kn;  // k and n of the tracker's block came from an R header
  reg [BLK_W-1:0] trk_block[0:CHANNELS-1];
  reg [POS_W-1:0] trk_pos[0:CHANNELS-1];
  reg [HFH_SEQ_W-1:0] trk_seq[0:CHANNELS-1];
  reg [KN_W-1:0] trk_k[0:CHANNELS-1];
  reg [KN_W-1:0] trk_n[0:CHANNELS-1];
  reg [CHANNELS-1:0] fin_known;
  reg [BLK_W-1:0] fin_last[0:CHANNELS-1];
  reg [CHANNELS-1:0] refused_valid;
  reg [BLK_W-1:0] refused_block[0:CHANNELS-1];

  // PIPELINE REGISTERS
  reg p1_valid;
  reg [LINE_W-1:0] p1_line;
  reg [ENTRY_W-1:0] p1_entry;
  reg [HFH_KIND_W-1:0] p1_kind;
  reg [HFH_CH_W-1:0] p1_channel;
  reg [HFH_SEQ_W-1:0] p1_seq;
  reg [HFH_CNT_W-1:0] p1_count;
  reg [31:0] p1_fec;

  reg p2_valid;
  reg [LINE_W-1:0] p2_line;
  reg [ENTRY_W-1:0] p2_entry;
  reg [HFH_KIND_W-1:0] p2_kind;
  reg [HFH_CH_W-1:0] p2_channel;
  reg [HFH_SEQ_W-1:0] p2_seq;
  reg [TAG_W:0] p2_end;  // low half of s + c and its carry
  reg [31:0] p2_fec;
  reg p2_fec_en;
  reg p2_trk_valid;
  reg p2_trk_seq_valid;
  reg p2_trk_kn;
  reg [BLK_W-1:0] p2_trk_block;
  reg [POS_W-1:0] p2_trk_pos;
  reg [HFH_SEQ_W-1:0] p2_trk_seq;
  reg [KN_W-1:0] p2_trk_k;
  reg [KN_W-1:0] p2_trk_n;
  reg p2_fin_known;
  reg [BLK_W-1:0] p2_fin_last;
  reg p2_refused;
  reg [BLK_W-1:0] p2_refused_block;

  reg p3_valid;
  reg p3_fec_en;
  reg [LINE_W-1:0] p3_line;
  reg [ENTRY_W-1:0] p3_entry;
  reg [HFH_CH_W-1:0] p3_channel;
  reg [TAG_W-1:0] p3_first;
  reg [TAG_W-1:0] p3_end;
  reg p3_parity;
  reg p3_radio;
  reg p3_cand;
  reg [BLK_W-1:0] p3_block;
  reg [POS_W-1:0] p3_pos;
  reg [KN_W-1:0] p3_k;
  reg [KN_W-1:0] p3_n;
  reg p3_found;
  reg [SLOT_W-1:0] p3_slot;
  reg p3_discard;
  reg p3_trk_write;
  reg [BLK_W-1:0] p3_trk_block;
  reg [POS_W-1:0] p3_trk_pos;
  reg [HFH_SEQ_W-1:0] p3_trk_seq;
  reg p3_trk_seq_valid;
  reg p3_trk_kn;
  reg [KN_W-1:0] p3_trk_k;
  reg [KN_W-1:0] p3_trk_n;

  // STAGE 0: PICK A HEADER
  // A header waits while a header of its channel is in the pipeline, so every stage reads
  // channel and slot state that the previous header of the channel has already written.
  reg [LINES-1:0] free_of_hazard;
  reg [HFH_CH_W-1:0] line_channel;

  always @* begin : header_hazard
    integer l;
    for (l = 0; l < LINES; l = l + 1) begin
      line_channel = req_channel[l*HFH_CH_W+:HFH_CH_W];
      free_of_hazard[l] = ~(p1_valid & (p1_channel == line_channel)) &
          ~(p2_valid & (p2_channel == line_channel)) &
          ~(p3_valid & (p3_channel == line_channel));
    end
    req_ready = {LINES{1'b0}};
    if (req_valid[0] & free_of_hazard[0]) begin
      req_ready[0] = 1'b1;
    end else if (req_valid[1] & free_of_hazard[1]) begin
      req_ready[1] = 1'b1;
    end else if (req_valid[2] & free_of_hazard[2]) begin
      req_ready[2] = 1'b1;
    end
  end

  reg [LINE_W-1:0] pick;
  always @* begin
    pick = req_ready[1] ? 2'd1 : (req_ready[2] ? 2'd2 : 2'd0);
  end

  // STAGE 2: CANDIDATE POSITION
  wire p2_radio;
  wire known_hit_valid;
  wire [SLOT_W-1:0] known_hit_slot;
  wire [POS_W-1:0] known_hit_pos;
  reg known_wr_valid;
  reg [SLOT_W-1:0] known_wr_slot;
  reg [POS_W-1:0] known_wr_pos;
  reg [TAG_W-1:0] known_wr_first;
  reg [TAG_W-1:0] known_wr_end;

  assign p2_radio = (p2_line == LINE_R);

  hfh_syn_known u_known (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .slot_take   (slot_take),
      .slot_busy   (slot_busy),
      .slot_channel(slot_channel),
      .slot_k      (slot_k),
      .cmp_channel (p2_channel),
      .cmp_first   (p2_seq[TAG_W-1:0]),
      .cmp_end     (p2_end[TAG_W-1:0]),
      .hit_valid   (known_hit_valid),
      .hit_slot    (known_hit_slot),
      .hit_pos     (known_hit_pos),
      .wr_valid    (known_wr_valid),
      .wr_slot     (known_wr_slot),
      .wr_pos      (known_wr_pos),
      .wr_first    (known_wr_first),
      .wr_end      (known_wr_end)
  );

  wire c2_cand;
  wire [BLK_W-1:0] c2_block;
  wire [POS_W-1:0] c2_pos;
  wire [KN_W-1:0] c2_k;
  wire [KN_W-1:0] c2_n;
  wire c2_found;
  wire [SLOT_W-1:0] c2_slot;
  wire c2_discard;
  wire c2_trk_write;
  wire [BLK_W-1:0] c2_trk_block;
  wire [POS_W-1:0] c2_trk_pos;
  wire c2_trk_seq_valid;
  wire c2_trk_kn;
  wire [KN_W-1:0] c2_trk_k;
  wire [KN_W-1:0] c2_trk_n;
  wire c2_keep_seq;

  hfh_syn_candidate u_candidate (
      .radio          (p2_radio),
      .channel        (p2_channel),
      .seq            (p2_seq),
      .fec            (p2_fec),
      .trk_valid      (p2_trk_valid),
      .trk_seq_valid  (p2_trk_seq_valid),
      .trk_kn         (p2_trk_kn),
      .trk_block      (p2_trk_block),
      .trk_pos        (p2_trk_pos),
      .trk_seq        (p2_trk_seq),
      .trk_k          (p2_trk_k),
      .trk_n          (p2_trk_n),
      .fin_known      (p2_fin_known),
      .fin_last       (p2_fin_last),
      .refused        (p2_refused),
      .refused_block  (p2_refused_block),
      .known_hit_valid(known_hit_valid),
      .known_hit_slot (known_hit_slot),
      .known_hit_pos  (known_hit_pos),
      .slot_busy      (slot_busy),
      .slot_channel   (slot_channel),
      .slot_block     (slot_block),
      .slot_k         (slot_k),
      .slot_n         (slot_n),
      .cand           (c2_cand),
      .cand_block     (c2_block),
      .cand_pos       (c2_pos),
      .cand_k         (c2_k),
      .cand_n         (c2_n),
      .cand_found     (c2_found),
      .cand_slot      (c2_slot),
      .cand_discard   (c2_discard),
      .next_write     (c2_trk_write),
      .next_block     (c2_trk_block),
      .next_pos       (c2_trk_pos),
      .next_seq_valid (c2_trk_seq_valid),
      .next_kn        (c2_trk_kn),
      .next_k         (c2_trk_k),
      .next_n         (c2_trk_n),
      .keep_seq       (c2_keep_seq)
  );

  // STAGE 3: DECISION
  wire [KN_W-1:0] p3_slot_k;
  wire [KN_W-1:0] p3_slot_n;
  wire p3_slot_same;
  wire [STATE_W-1:0] p3_state;
  wire p3_shape_ok;
  wire p3_fits;
  reg p3_free_found;
  reg [SLOT_W-1:0] p3_free_slot;

  assign p3_slot_k = slot_k[p3_slot*KN_W+:KN_W];
  assign p3_slot_n = slot_n[p3_slot*KN_W+:KN_W];
  assign p3_slot_same = p3_found & slot_busy[p3_slot] &
      (slot_channel[p3_slot*HFH_CH_W+:HFH_CH_W] == p3_channel) &
      (slot_block[p3_slot*BLK_W+:BLK_W] == p3_block);
  assign p3_state = pos_state[(p3_slot*POSITIONS+p3_pos)*STATE_W+:STATE_W];
  assign p3_shape_ok = (p3_k != {KN_W{1'b0}}) & (p3_n > p3_k) & (p3_n <= 7'd64) &
      (p3_n - p3_k <= 7'd16) & ({1'b0, p3_pos} < p3_n);
  assign p3_fits = ({1'b0, p3_pos} < p3_slot_n) &
      (~p3_radio | ((p3_k == p3_slot_k) & (p3_n == p3_slot_n)));

  always @* begin : free_slot
    integer s;
    p3_free_found = 1'b0;
    p3_free_slot  = {SLOT_W{1'b0}};
    for (s = HFH_SLOTS - 1; s >= 0; s = s - 1) begin
      if (!slot_busy[s]) begin
        p3_free_found = 1'b1;
        p3_free_slot  = s[SLOT_W-1:0];
      end
    end
  end

  reg d3_placed;
  reg d3_added;
  reg d3_take;
  reg d3_refuse;
  reg [SLOT_W-1:0] d3_slot;
  reg [7:0] d3_b;

  always @* begin
    d3_placed = 1'b0;
    d3_added = 1'b0;
    d3_take = 1'b0;
    d3_refuse = 1'b0;
    d3_slot = p3_slot;
    d3_b = slot_b[p3_slot*8+:8];
    if (p3_valid & p3_fec_en & p3_cand & ~p3_discard) begin
      if (p3_slot_same) begin
        d3_placed = p3_fits;
        d3_added  = p3_fits & slot_accum[p3_slot] & (p3_state == POS_EMPTY);
      end else if (p3_found) begin
        d3_placed = 1'b0;
      end else if (p3_shape_ok) begin
        if (p3_free_found) begin
          d3_take = 1'b1;
          d3_placed = 1'b1;
          d3_added = 1'b1;
          d3_slot = p3_free_slot;
          d3_b = csr_fec_b;
        end else begin
          d3_refuse = 1'b1;
        end
      end
    end
  end

  // Slot state changes in the decision cycle, so the next header sees them.
  wire [KN_W-1:0] d3_m;

  assign take_valid = d3_take;
  assign take_slot = d3_slot;
  assign take_channel = p3_channel;
  assign take_block = p3_block;
  assign take_k = p3_k;
  assign take_n = p3_n;
  assign take_b = csr_fec_b;
  assign add_valid = d3_added;
  assign add_slot = d3_slot;
  assign add_pos = p3_pos;
  assign add_line = p3_line;
  assign d3_m = p3_n - 7'd1 - {1'b0, p3_pos};

  wire unused_m = d3_m[KN_W-1];

  // REGISTERS
  always @(posedge clk or negedge rst_n) begin : place_regs
    integer c;
    if (!rst_n) begin
      trk_valid <= {CHANNELS{1'b0}};
      trk_seq_valid <= {CHANNELS{1'b0}};
      trk_kn <= {CHANNELS{1'b0}};
      fin_known <= {CHANNELS{1'b0}};
      refused_valid <= {CHANNELS{1'b0}};
      for (c = 0; c < CHANNELS; c = c + 1) begin
        trk_block[c] <= {BLK_W{1'b0}};
        trk_pos[c] <= {POS_W{1'b0}};
        trk_seq[c] <= {HFH_SEQ_W{1'b0}};
        trk_k[c] <= {KN_W{1'b0}};
        trk_n[c] <= {KN_W{1'b0}};
        fin_last[c] <= {BLK_W{1'b0}};
        refused_block[c] <= {BLK_W{1'b0}};
      end
      p1_valid <= 1'b0;
      p1_line <= {LINE_W{1'b0}};
      p1_entry <= {ENTRY_W{1'b0}};
      p1_kind <= {HFH_KIND_W{1'b0}};
      p1_channel <= {HFH_CH_W{1'b0}};
      p1_seq <= {HFH_SEQ_W{1'b0}};
      p1_count <= {HFH_CNT_W{1'b0}};
      p1_fec <= 32'd0;
      p2_valid <= 1'b0;
      p2_line <= {LINE_W{1'b0}};
      p2_entry <= {ENTRY_W{1'b0}};
      p2_kind <= {HFH_KIND_W{1'b0}};
      p2_channel <= {HFH_CH_W{1'b0}};
      p2_seq <= {HFH_SEQ_W{1'b0}};
      p2_end <= {(TAG_W + 1) {1'b0}};
      p2_fec <= 32'd0;
      p2_fec_en <= 1'b0;
      p2_trk_valid <= 1'b0;
      p2_trk_seq_valid <= 1'b0;
      p2_trk_kn <= 1'b0;
      p2_trk_block <= {BLK_W{1'b0}};
      p2_trk_pos <= {POS_W{1'b0}};
      p2_trk_seq <= {HFH_SEQ_W{1'b0}};
      p2_trk_k <= {KN_W{1'b0}};
      p2_trk_n <= {KN_W{1'b0}};
      p2_fin_known <= 1'b0;
      p2_fin_last <= {BLK_W{1'b0}};
      p2_refused <= 1'b0;
      p2_refused_block <= {BLK_W{1'b0}};
      p3_valid <= 1'b0;
      p3_fec_en <= 1'b0;
      p3_line <= {LINE_W{1'b0}};
      p3_entry <= {ENTRY_W{1'b0}};
      p3_channel <= {HFH_CH_W{1'b0}};
      p3_first <= {TAG_W{1'b0}};
      p3_end <= {TAG_W{1'b0}};
      p3_parity <= 1'b0;
      p3_radio <= 1'b0;
      p3_cand <= 1'b0;
      p3_block <= {BLK_W{1'b0}};
      p3_pos <= {POS_W{1'b0}};
      p3_k <= {KN_W{1'b0}};
      p3_n <= {KN_W{1'b0}};
      p3_found <= 1'b0;
      p3_slot <= {SLOT_W{1'b0}};
      p3_discard <= 1'b0;
      p3_trk_write <= 1'b0;
      p3_trk_block <= {BLK_W{1'b0}};
      p3_trk_pos <= {POS_W{1'b0}};
      p3_trk_seq <= {HFH_SEQ_W{1'b0}};
      p3_trk_seq_valid <= 1'b0;
      p3_trk_kn <= 1'b0;
      p3_trk_k <= {KN_W{1'b0}};
      p3_trk_n <= {KN_W{1'b0}};
      dec_valid <= 1'b0;
      dec_line <= {LINE_W{1'b0}};
      dec_entry <= {ENTRY_W{1'b0}};
      dec_placed <= 1'b0;
      dec_added <= 1'b0;
      dec_slot <= {SLOT_W{1'b0}};
      dec_pos <= {POS_W{1'b0}};
      dec_epoch <= {EPOCH_W{1'b0}};
      dec_m <= {POS_W{1'b0}};
      dec_bm <= 14'd0;
      rblk_valid <= 1'b0;
      rblk_channel <= {HFH_CH_W{1'b0}};
      rblk_block <= {BLK_W{1'b0}};
      known_wr_valid <= 1'b0;
      known_wr_slot <= {SLOT_W{1'b0}};
      known_wr_pos <= {POS_W{1'b0}};
      known_wr_first <= {TAG_W{1'b0}};
      known_wr_end <= {TAG_W{1'b0}};
      shortage <= 1'b0;
    end else if (clear) begin
      trk_valid <= {CHANNELS{1'b0}};
      trk_seq_valid <= {CHANNELS{1'b0}};
      trk_kn <= {CHANNELS{1'b0}};
      fin_known <= {CHANNELS{1'b0}};
      refused_valid <= {CHANNELS{1'b0}};
      p1_valid <= 1'b0;
      p2_valid <= 1'b0;
      p3_valid <= 1'b0;
      dec_valid <= 1'b0;
      rblk_valid <= 1'b0;
      known_wr_valid <= 1'b0;
      shortage <= 1'b0;
    end else begin

      // Stage 0 to 1
      p1_valid <= |req_ready;
      p1_line <= pick;
      p1_entry <= req_entry[pick*ENTRY_W+:ENTRY_W];
      p1_kind <= req_kind[pick*HFH_KIND_W+:HFH_KIND_W];
      p1_channel <= req_channel[pick*HFH_CH_W+:HFH_CH_W];
      p1_seq <= req_seq[pick*HFH_SEQ_W+:HFH_SEQ_W];
      p1_count <= req_count[pick*HFH_CNT_W+:HFH_CNT_W];
      p1_fec <= (pick == LINE_R) ? req_fec[pick*32+:32] : 32'd0;

      // Stage 1 to 2
      p2_valid <= p1_valid;
      p2_line <= p1_line;
      p2_entry <= p1_entry;
      p2_kind <= p1_kind;
      p2_channel <= p1_channel;
      p2_seq <= p1_seq;
      p2_end <= {1'b0, p1_seq[TAG_W-1:0]} + {{(TAG_W + 1 - HFH_CNT_W) {1'b0}}, p1_count};
      p2_fec <= p1_fec;
      p2_fec_en <= csr_chan_fec[p1_channel];
      p2_trk_valid <= trk_valid[p1_channel];
      p2_trk_seq_valid <= trk_seq_valid[p1_channel];
      p2_trk_kn <= trk_kn[p1_channel];
      p2_trk_block <= trk_block[p1_channel];
      p2_trk_pos <= trk_pos[p1_channel];
      p2_trk_seq <= trk_seq[p1_channel];
      p2_trk_k <= trk_k[p1_channel];
      p2_trk_n <= trk_n[p1_channel];
      p2_fin_known <= fin_known[p1_channel];
      p2_fin_last <= fin_last[p1_channel];
      p2_refused <= refused_valid[p1_channel];
      p2_refused_block <= refused_block[p1_channel];

      // Stage 2 to 3
      p3_valid <= p2_valid;
      p3_fec_en <= p2_fec_en;
      p3_line <= p2_line;
      p3_entry <= p2_entry;
      p3_channel <= p2_channel;
      p3_first <= p2_seq[TAG_W-1:0];
      p3_end <= p2_end[TAG_W-1:0];
      p3_parity <= (p2_kind == HFH_KIND_PARITY);
      p3_radio <= p2_radio;
      p3_cand <= c2_cand;
      p3_block <= c2_block;
      p3_pos <= c2_pos;
      p3_k <= c2_k;
      p3_n <= c2_n;
      p3_found <= c2_found;
      p3_slot <= c2_slot;
      p3_discard <= c2_discard;
      p3_trk_write <= c2_trk_write;
      p3_trk_block <= c2_trk_block;
      p3_trk_pos <= c2_trk_pos;
      // The high half of s + c is finished here, so neither stage holds a 64-bit add.
      p3_trk_seq <= c2_keep_seq ? p2_trk_seq : {
        p2_seq[HFH_SEQ_W-1:TAG_W] + {{(HFH_SEQ_W - TAG_W - 1) {1'b0}}, p2_end[TAG_W]},
        p2_end[TAG_W-1:0]
      };
      p3_trk_seq_valid <= c2_trk_seq_valid;
      p3_trk_kn <= c2_trk_kn;
      p3_trk_k <= p2_radio ? c2_trk_k : p2_trk_k;
      p3_trk_n <= p2_radio ? c2_trk_n : p2_trk_n;

      // Stage 3: tables and slot state
      shortage <= d3_refuse;
      rblk_valid <= p3_valid & p3_fec_en & p3_radio & p3_cand;
      rblk_channel <= p3_channel;
      rblk_block <= p3_block;
      known_wr_valid <= d3_placed & ((p3_pos < p3_k[POS_W-1:0]) | p3_parity);
      known_wr_slot <= d3_slot;
      known_wr_pos <= p3_parity ? {POS_W{1'b0}} : p3_pos;
      known_wr_first <= p3_first;
      known_wr_end <= p3_end;

      if (p3_valid & p3_fec_en & p3_trk_write) begin
        trk_valid[p3_channel] <= 1'b1;
        trk_seq_valid[p3_channel] <= p3_trk_seq_valid;
        trk_kn[p3_channel] <= p3_trk_kn;
        trk_block[p3_channel] <= p3_trk_block;
        trk_pos[p3_channel] <= p3_trk_pos;
        trk_seq[p3_channel] <= p3_trk_seq;
        trk_k[p3_channel] <= p3_trk_k;
        trk_n[p3_channel] <= p3_trk_n;
      end
      if (d3_refuse) begin
        refused_valid[p3_channel] <= 1'b1;
        refused_block[p3_channel] <= p3_block;
      end

      // Decision to the power stages
      dec_valid <= p3_valid;
      dec_line <= p3_line;
      dec_entry <= p3_entry;
      dec_placed <= d3_placed;
      dec_added <= d3_added;
      dec_slot <= d3_slot;
      dec_pos <= p3_pos;
      dec_epoch <= slot_epoch[d3_slot*EPOCH_W+:EPOCH_W];
      dec_m <= d3_m[POS_W-1:0];
      dec_bm <= d3_b * d3_m[POS_W-1:0];

      // Finished blocks and channel resets. Blocks can finish out of order, so a report of
      // a block older than the recorded one leaves the record alone.
      if (fin_valid && (!fin_known[fin_channel] || ahead(fin_block, fin_last[fin_channel]))) begin
        fin_known[fin_channel] <= 1'b1;
        fin_last[fin_channel]  <= fin_block;
      end
      if (chan_clear_valid) begin
        trk_valid[chan_clear_channel] <= 1'b0;
        trk_seq_valid[chan_clear_channel] <= 1'b0;
        fin_known[chan_clear_channel] <= 1'b0;
        refused_valid[chan_clear_channel] <= 1'b0;
      end
    end
  end

  // SERIAL ORDER OF BLOCK NUMBERS
  function automatic ahead;
    input [BLK_W-1:0] later;
    input [BLK_W-1:0] earlier;
    reg [BLK_W-1:0] diff;
    begin
      diff  = later - earlier;
      ahead = (diff != {BLK_W{1'b0}}) & ~diff[BLK_W-1];
    end
  endfunction

endmodule
