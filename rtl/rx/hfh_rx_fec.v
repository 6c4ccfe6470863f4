// Radio FEC header decode and check.

module hfh_rx_fec (
    fec_bytes,
    fec_ok,
    fec_parity,
    fec_pos,
    fec_k,
    fec_n,
    fec_block,
    fec_seq,
    fec_count
);

  `include "hfh_defs.vh"

  localparam CRC_BYTES = HFH_FEC_HDR_BYTES - 2;

  input wire [HFH_FEC_HDR_BYTES*8-1:0] fec_bytes;
  output wire fec_ok;
  output wire fec_parity;
  output wire [HFH_FEC_POS_W-1:0] fec_pos;
  output wire [HFH_FEC_KN_W-1:0] fec_k;
  output wire [HFH_FEC_KN_W-1:0] fec_n;
  output wire [HFH_FEC_BLK_W-1:0] fec_block;
  output wire [HFH_SEQ_W-1:0] fec_seq;
  output wire [HFH_CNT_W-1:0] fec_count;

  // HEADER CRC
  wire [(CRC_BYTES+1)*16-1:0] crc_chain;

  assign crc_chain[15:0] = 16'hFFFF;

  genvar i;
  generate
    for (i = 0; i < CRC_BYTES; i = i + 1) begin : g_crc
      hfh_crc16_ccitt_8 u_crc (
          .crc_in (crc_chain[i*16+:16]),
          .data   (fec_bytes[i*8+:8]),
          .crc_out(crc_chain[(i+1)*16+:16])
      );
    end
  endgenerate

  // Bytes 4 to 11 and 12 to 13 are big endian.
  generate
    for (i = 0; i < 8; i = i + 1) begin : g_seq
      assign fec_seq[i*8+:8] = fec_bytes[(11-i)*8+:8];
    end
  endgenerate

  wire [15:0] crc_rx;
  wire [ 7:0] k_raw;
  wire [ 7:0] n_raw;

  assign crc_rx     = {fec_bytes[14*8+:8], fec_bytes[15*8+:8]};
  assign fec_count  = {fec_bytes[12*8+:8], fec_bytes[13*8+:8]};
  assign k_raw      = fec_bytes[8+:8];
  assign n_raw      = fec_bytes[16+:8];
  assign fec_block  = fec_bytes[24+:8];

  // Bit 6 of byte 0 is reserved and not checked.
  assign fec_parity = fec_bytes[7];
  assign fec_pos    = fec_bytes[HFH_FEC_POS_W-1:0];
  assign fec_k      = k_raw[HFH_FEC_KN_W-1:0];
  assign fec_n      = n_raw[HFH_FEC_KN_W-1:0];

  // RANGE CHECKS
  wire [7:0] parity_span;
  wire       k_ok;
  wire       n_ok;
  wire       pos_ok;
  wire       type_ok;

  assign parity_span = n_raw - k_raw;
  assign k_ok = (k_raw != 8'd0) && (k_raw < HFH_FEC_MAX_N);
  assign n_ok = (n_raw > k_raw) && (n_raw <= HFH_FEC_MAX_N) && (parity_span <= HFH_FEC_MAX_PARITY);
  assign pos_ok = {2'b00, fec_pos} < n_raw;
  assign type_ok = fec_parity == ({2'b00, fec_pos} >= k_raw);

  assign fec_ok = (crc_chain[CRC_BYTES*16+:16] == crc_rx) && k_ok && n_ok && pos_ok && type_ok;

endmodule
