// Hold register offers: a held packet at or before E offered from its source register.

module hfh_hold_slot_offer (
    clk,
    rst_n,
    clear,
    eligible,
    slot_res,
    slot_bad,
    slot_handle,
    slot_channel,
    slot_first,
    slot_end,
    slot_count,
    slot_plen,
    slot_poff,
    slot_moff,
    slot_lenfmt,
    slot_seqw,
    slot_time,
    slot_flags,
    res_valid,
    res_bad,
    res_handle,
    offer_valid,
    offer_slot,
    offer_handle,
    offer_channel,
    offer_first,
    offer_end,
    offer_count,
    offer_plen,
    offer_poff,
    offer_moff,
    offer_lenfmt,
    offer_seqw,
    offer_time,
    offer_flags,
    offer_res,
    offer_bad,
    offer_taken,
    grant_valid
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hfh_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam S = HFH_SOURCES;
  localparam H_W = HFH_HANDLE_W;
  localparam SRC_W = 3;

  input wire clk;
  input wire rst_n;
  input wire clear;

  // SOURCE REGISTERS
  input wire [S-1:0] eligible;  // held, check open, first at or before E
  input wire [S-1:0] slot_res;  // check known
  input wire [S-1:0] slot_bad;
  input wire [S*H_W-1:0] slot_handle;
  input wire [S*HFH_CH_W-1:0] slot_channel;
  input wire [S*HFH_SEQ_W-1:0] slot_first;
  input wire [S*HFH_SEQ_W-1:0] slot_end;
  input wire [S*HFH_CNT_W-1:0] slot_count;
  input wire [S*HFH_PLEN_W-1:0] slot_plen;
  input wire [S*HFH_POFF_W-1:0] slot_poff;
  input wire [S*HFH_MOFF_W-1:0] slot_moff;
  input wire [S*4-1:0] slot_lenfmt;
  input wire [S*4-1:0] slot_seqw;
  input wire [S*HFH_TS_W-1:0] slot_time;
  input wire [S*3-1:0] slot_flags;
  input wire [S-1:0] res_valid;
  input wire [S-1:0] res_bad;
  input wire [S*H_W-1:0] res_handle;

  // OFFER
  output reg offer_valid;
  output reg [SRC_W-1:0] offer_slot;
  output reg [H_W-1:0] offer_handle;
  output reg [HFH_CH_W-1:0] offer_channel;
  output reg [HFH_SEQ_W-1:0] offer_first;
  output reg [HFH_SEQ_W-1:0] offer_end;
  output reg [HFH_CNT_W-1:0] offer_count;
  output reg [HFH_PLEN_W-1:0] offer_plen;
  output reg [HFH_POFF_W-1:0] offer_poff;
  output reg [HFH_MOFF_W-1:0] offer_moff;
  output reg [3:0] offer_lenfmt;
  output reg [3:0] offer_seqw;
  output reg [HFH_TS_W-1:0] offer_time;
  output reg [2:0] offer_flags;
  output wire offer_res;  // check of the offered packet known now
  output wire offer_bad;  // known, and it failed
  input wire offer_taken;  // the offer engine took the offer this cycle
  input wire grant_valid;

  reg offer_held_q;  // the offer engine holds the offer until its grant

  // PICK
  // The lowest eligible source is offered, one at a time.
  reg [S-1:0] offer_pick;

  always @* begin : b_offer_pick
    integer g;

    offer_pick = {S{1'b0}};
    for (g = S - 1; g >= 0; g = g - 1) begin
      if (eligible[g]) begin
        offer_pick = {S{1'b0}};
        offer_pick[g] = 1'b1;
      end
    end
  end

  assign offer_res = slot_res[offer_slot] ||
      (res_valid[offer_slot] && res_handle[offer_slot*H_W+:H_W] == offer_handle);
  assign offer_bad = (slot_res[offer_slot] && slot_bad[offer_slot]) ||
      (res_valid[offer_slot] && res_handle[offer_slot*H_W+:H_W] == offer_handle &&
       res_bad[offer_slot]);

  // OFFER REGISTER
  // An offer not yet taken is withdrawn when its check arrives, so the source register
  // settles without waiting for the offer engine.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_valid  <= 1'b0;
      offer_held_q <= 1'b0;
    end else if (clear) begin
      offer_valid  <= 1'b0;
      offer_held_q <= 1'b0;
    end else begin
      if (offer_taken) begin
        offer_held_q <= 1'b1;
      end
      if (grant_valid) begin
        offer_valid  <= 1'b0;
        offer_held_q <= 1'b0;
      end else if (offer_valid && !offer_held_q && !offer_taken && offer_res) begin
        offer_valid <= 1'b0;
      end else if (!offer_valid && |offer_pick) begin
        offer_valid <= 1'b1;
      end
    end
  end

  // FIELDS
  always @(posedge clk) begin : b_fields
    integer g;

    for (g = S - 1; g >= 0; g = g - 1) begin
      if (offer_pick[g] && !offer_valid) begin
        offer_slot <= g[SRC_W-1:0];
        offer_handle <= slot_handle[g*H_W+:H_W];
        offer_channel <= slot_channel[g*HFH_CH_W+:HFH_CH_W];
        offer_first <= slot_first[g*HFH_SEQ_W+:HFH_SEQ_W];
        offer_end <= slot_end[g*HFH_SEQ_W+:HFH_SEQ_W];
        offer_count <= slot_count[g*HFH_CNT_W+:HFH_CNT_W];
        offer_plen <= slot_plen[g*HFH_PLEN_W+:HFH_PLEN_W];
        offer_poff <= slot_poff[g*HFH_POFF_W+:HFH_POFF_W];
        offer_moff <= slot_moff[g*HFH_MOFF_W+:HFH_MOFF_W];
        offer_lenfmt <= slot_lenfmt[g*4+:4];
        offer_seqw <= slot_seqw[g*4+:4];
        offer_time <= slot_time[g*HFH_TS_W+:HFH_TS_W];
        offer_flags <= slot_flags[g*3+:3];
      end
    end
  end

endmodule
