// Column beat from two raw beats, shifted by the payload offset and cut at the payload length.

module hfh_syn_align (
    prev_beat,
    cur_beat,
    poff,
    plen,
    word,
    column_beat,
    keep
);

  `include "hfh_defs.vh"

  localparam WORD_W = HFH_SYN_WORD_IDX_W;
  localparam BYTES = HFH_KEEP_W;

  input wire [HFH_DATA_W-1:0] prev_beat;
  input wire [HFH_DATA_W-1:0] cur_beat;
  input wire [HFH_POFF_W-1:0] poff;
  input wire [HFH_PLEN_W-1:0] plen;
  input wire [WORD_W-1:0] word;
  output reg [HFH_DATA_W-1:0] column_beat;
  output reg [BYTES-1:0] keep;

  reg [2*HFH_DATA_W-1:0] pair;
  reg [  HFH_DATA_W-1:0] shifted;
  reg [  HFH_PLEN_W+1:0] first_column;

  always @* begin : shift_and_cut
    integer j;
    pair = {cur_beat, prev_beat};
    shifted = pair[poff*8+:HFH_DATA_W];
    first_column = {2'b00, word, 3'b000};
    for (j = 0; j < BYTES; j = j + 1) begin
      keep[j] = (first_column + j[HFH_PLEN_W+1:0]) < {2'b00, plen};
      column_beat[8*j+:8] = shifted[8*j+:8] & {8{keep[j]}};
    end
  end

endmodule
