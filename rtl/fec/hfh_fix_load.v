// Weight store of the correction datapath and the load stage of a started position.

module hfh_fix_load (
    clk,
    rst_n,
    clear,
    wgt_we,
    wgt_slot,
    wgt_pos,
    wgt_data,
    start_valid,
    start_slot,
    start_pos,
    load_valid,
    load_slot,
    load_erase,
    load_sus_pos,
    load_sus_used,
    load_wgt,
    load_rank,
    load_row
);

  `include "hfh_defs.vh"
  `include "hfh_fec_defs.vh"

  localparam SLOTS = HFH_SLOTS;
  localparam POSITIONS = HFH_FEC_POSITIONS;
  localparam POS_W = HFH_FEC_POS_W;
  localparam SUS_N = HFH_FEC_SUS_PER_SLOT;
  localparam SUS_IDX_W = HFH_FEC_SUS_IDX_W;
  localparam WGT_W = HFH_FEC_WGT_W;
  localparam COUNT_W = 7;

  input wire clk;
  input wire rst_n;
  input wire clear;

  input wire wgt_we;
  input wire [HFH_SLOT_W-1:0] wgt_slot;
  input wire [POS_W-1:0] wgt_pos;
  input wire [WGT_W-1:0] wgt_data;

  input wire start_valid;
  input wire [HFH_SLOT_W-1:0] start_slot;
  input wire [POS_W-1:0] start_pos;

  // Position in the load stage and the job fields of its slot
  output reg load_valid;
  output reg [HFH_SLOT_W-1:0] load_slot;
  input wire [POSITIONS-1:0] load_erase;
  input wire [SUS_N*POS_W-1:0] load_sus_pos;
  input wire [SUS_N-1:0] load_sus_used;
  output wire [WGT_W-1:0] load_wgt;
  output wire [3:0] load_rank;  // erased positions below, at most 15
  output reg [SUS_IDX_W-1:0] load_row;

  reg [POS_W-1:0] load_pos;

  // WEIGHT STORE
  hfh_ram_1r1w #(
      .WIDTH(WGT_W),
      .DEPTH(SLOTS * POSITIONS)
  ) u_wgt (
      .clk  (clk),
      .we   (wgt_we),
      .waddr({wgt_slot, wgt_pos}),
      .wdata(wgt_data),
      .re   (start_valid),
      .raddr({start_slot, start_pos}),
      .rdata(load_wgt)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_valid <= 1'b0;
      load_slot  <= {HFH_SLOT_W{1'b0}};
      load_pos   <= {POS_W{1'b0}};
    end else if (clear) begin
      load_valid <= 1'b0;
      load_slot  <= {HFH_SLOT_W{1'b0}};
      load_pos   <= {POS_W{1'b0}};
    end else begin
      load_valid <= start_valid;
      if (start_valid) begin
        load_slot <= start_slot;
        load_pos  <= start_pos;
      end
    end
  end

  // RANK AND SUSPECT ROW
  reg  [POSITIONS-1:0] erase_below;
  wire [  COUNT_W-1:0] rank_full;

  always @* begin : load_stage
    integer t;
    integer p;
    for (p = 0; p < POSITIONS; p = p + 1) begin
      erase_below[p] = load_erase[p] && (p < load_pos);
    end

    // A position is held in at most one used row, so the matches are ORed
    load_row = {SUS_IDX_W{1'b0}};
    for (t = 0; t < SUS_N; t = t + 1) begin
      if (load_sus_used[t] && (load_sus_pos[t*POS_W+:POS_W] == load_pos)) begin
        load_row = load_row | t[SUS_IDX_W-1:0];
      end
    end
  end

  hfh_fix_count u_rank (
      .count_mask(erase_below),
      .count_ones(rank_full)
  );

  assign load_rank = rank_full[3:0];

  // At most 16 positions are erased, so the rank fits four bits
  wire unused_rank = ^rank_full[COUNT_W-1:4];

endmodule
