// CRC-16/CCITT-FALSE next state over one byte.

module hfh_crc16_ccitt_8 (
    input  wire [15:0] crc_in,
    input  wire [ 7:0] data,
    output wire [15:0] crc_out
);

  localparam integer CRC_W = 16;
  localparam integer DATA_W = 8;
  localparam integer TERMS_W = CRC_W + DATA_W;
  localparam [CRC_W-1:0] POLY = 16'h1021;

  // Input masks of every state bit after 'count' data bits, bit k at [k*TERMS_W +: TERMS_W].
  // Term index k < CRC_W is crc_in[k], term CRC_W + j is data[j], and data[7] goes first.
  function [CRC_W*TERMS_W-1:0] state_masks;
    input integer count;
    reg     [CRC_W*TERMS_W-1:0] state;
    reg     [      TERMS_W-1:0] feedback;
    integer                     j;
    integer                     k;
    begin
      state = {CRC_W * TERMS_W{1'b0}};
      for (k = 0; k < CRC_W; k = k + 1) begin
        state[k*TERMS_W+k] = 1'b1;
      end
      for (j = 0; j < count; j = j + 1) begin
        feedback = state[(CRC_W-1)*TERMS_W+:TERMS_W];
        feedback[TERMS_W-1-j] = ~feedback[TERMS_W-1-j];
        for (k = CRC_W - 1; k > 0; k = k - 1) begin
          state[k*TERMS_W+:TERMS_W] = state[(k-1)*TERMS_W+:TERMS_W] ^ (feedback & {TERMS_W{POLY[k]}});
        end
        state[0+:TERMS_W] = feedback & {TERMS_W{POLY[0]}};
      end
      state_masks = state;
    end
  endfunction

  localparam [CRC_W*TERMS_W-1:0] MASKS = state_masks(DATA_W);

  wire [TERMS_W-1:0] terms;

  assign terms = {data, crc_in};

  genvar b;
  generate
    for (b = 0; b < CRC_W; b = b + 1) begin : g_bit
      assign crc_out[b] = ^(terms & MASKS[b*TERMS_W+:TERMS_W]);
    end
  endgenerate

endmodule
