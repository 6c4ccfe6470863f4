// CRC-32 (IEEE 802.3, reflected) next state over up to eight bytes.

module hfh_crc32_64 (
    input  wire [31:0] crc_in,
    input  wire [63:0] data,
    input  wire [ 7:0] keep,
    output reg  [31:0] crc_out
);

  localparam integer CRC_W = 32;
  localparam integer DATA_W = 64;
  localparam integer BYTES = DATA_W / 8;
  localparam integer TERMS_W = CRC_W + DATA_W;
  localparam [CRC_W-1:0] POLY = 32'hEDB88320;

  // Input masks of every state bit after 'count' bytes, bit k at [k*TERMS_W +: TERMS_W].
  // Term index k < CRC_W is crc_in[k], term CRC_W + j is data[j].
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
      for (j = 0; j < 8 * count; j = j + 1) begin
        feedback = state[0+:TERMS_W];
        feedback[CRC_W+j] = ~feedback[CRC_W+j];
        for (k = 0; k < CRC_W - 1; k = k + 1) begin
          state[k*TERMS_W+:TERMS_W] = state[(k+1)*TERMS_W+:TERMS_W] ^ (feedback & {TERMS_W{POLY[k]}});
        end
        state[(CRC_W-1)*TERMS_W+:TERMS_W] = feedback & {TERMS_W{POLY[CRC_W-1]}};
      end
      state_masks = state;
    end
  endfunction

  wire [        TERMS_W-1:0] terms;
  wire [(BYTES+1)*CRC_W-1:0] next_state;
  wire [            BYTES:0] select;

  assign terms = {data, crc_in};

  // One XOR tree per byte count and state bit
  genvar n;
  genvar b;
  generate
    for (n = 0; n <= BYTES; n = n + 1) begin : g_count
      localparam [CRC_W*TERMS_W-1:0] MASKS = state_masks(n);
      for (b = 0; b < CRC_W; b = b + 1) begin : g_bit
        assign next_state[n*CRC_W+b] = ^(terms & MASKS[b*TERMS_W+:TERMS_W]);
      end
    end
  endgenerate

  // Byte count from the contiguous keep
  assign select[0] = ~keep[0];
  generate
    for (n = 1; n < BYTES; n = n + 1) begin : g_select
      assign select[n] = keep[n-1] & ~keep[n];
    end
  endgenerate
  assign select[BYTES] = keep[BYTES-1];

  integer i;
  always @* begin
    crc_out = {CRC_W{1'b0}};
    for (i = 0; i <= BYTES; i = i + 1) begin
      crc_out = crc_out | (next_state[i*CRC_W+:CRC_W] & {CRC_W{select[i]}});
    end
  end

endmodule
