// Rebuild buffer writes, running CRC-32 per slot and the trailer of each rebuilt packet.

module hfh_fix_fill (
    clk,
    rst_n,
    clear,
    fill_valid,
    fill_slot,
    fill_pos,
    fill_word,
    fill_buf,
    fill_data,
    buf_we,
    buf_waddr,
    buf_wdata,
    rec_push_valid,
    rec_push_slot,
    rec_push_buf,
    rec_push_data
);

  `include "hfh_defs.vh"
  `include "hfh_fec_defs.vh"

  localparam SLOTS = HFH_SLOTS;
  localparam WORD_W = HFH_SYN_WORD_IDX_W;
  localparam CRC_W = 32;
  localparam BUF_W = CRC_W + HFH_DATA_W;
  localparam BUF_ADDR_W = HFH_SLOT_W + 1 + WORD_W;
  localparam REC_W = HFH_FEC_REC_W;
  localparam LAST_WORD = HFH_FEC_TRAILER_WORD;

  input wire clk;
  input wire rst_n;
  input wire clear;

  input wire fill_valid;
  input wire [HFH_SLOT_W-1:0] fill_slot;
  input wire [HFH_FEC_POS_W-1:0] fill_pos;
  input wire [WORD_W-1:0] fill_word;
  input wire fill_buf;
  input wire [HFH_DATA_W-1:0] fill_data;

  output wire buf_we;
  output wire [BUF_ADDR_W-1:0] buf_waddr;
  output wire [BUF_W-1:0] buf_wdata;  // {CRC-32 state before the word, bytes}

  output wire rec_push_valid;
  output wire [HFH_SLOT_W-1:0] rec_push_slot;
  output wire rec_push_buf;
  output wire [REC_W-1:0] rec_push_data;

  // RUNNING STATE PER SLOT
  reg [CRC_W-1:0] crc_state[0:SLOTS-1];
  reg [SLOTS-1:0] nonzero_any;
  reg [HFH_FEC_COL_W-1:0] nonzero_last[0:SLOTS-1];  // last column with a non-zero byte

  wire first_word;
  wire last_word;
  wire [CRC_W-1:0] crc_before;
  wire [CRC_W-1:0] crc_after;
  reg [2:0] top_byte;
  reg word_nonzero;
  integer b;
  integer s;

  assign first_word = fill_word == {WORD_W{1'b0}};
  assign last_word  = fill_word == LAST_WORD[WORD_W-1:0];
  assign crc_before = first_word ? {CRC_W{1'b1}} : crc_state[fill_slot];

  hfh_crc32_64 u_crc (
      .crc_in (crc_before),
      .data   (fill_data),
      .keep   ({HFH_KEEP_W{1'b1}}),
      .crc_out(crc_after)
  );

  always @* begin
    top_byte = 3'd0;
    word_nonzero = 1'b0;
    for (b = 0; b < HFH_KEEP_W; b = b + 1) begin
      if (fill_data[8*b+:8] != 8'd0) begin
        top_byte = b[2:0];
        word_nonzero = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nonzero_any <= {SLOTS{1'b0}};
      for (s = 0; s < SLOTS; s = s + 1) begin
        crc_state[s] <= {CRC_W{1'b1}};
        nonzero_last[s] <= {HFH_FEC_COL_W{1'b0}};
      end
    end else if (clear) begin
      nonzero_any <= {SLOTS{1'b0}};
      for (s = 0; s < SLOTS; s = s + 1) begin
        crc_state[s] <= {CRC_W{1'b1}};
        nonzero_last[s] <= {HFH_FEC_COL_W{1'b0}};
      end
    end else if (fill_valid && !last_word) begin
      crc_state[fill_slot] <= crc_after;
      if (word_nonzero) begin
        nonzero_any[fill_slot]  <= 1'b1;
        nonzero_last[fill_slot] <= {fill_word, top_byte};
      end else if (first_word) begin
        nonzero_any[fill_slot] <= 1'b0;
      end
    end
  end

  // BUFFER WRITE
  assign buf_we = fill_valid;
  assign buf_waddr = {fill_slot, fill_buf, fill_word};
  assign buf_wdata = {crc_before, fill_data};

  // PACKET RECORD
  // The trailer word holds the length (columns 1,472 and 1,473) and the stored CRC-32
  // (1,474 to 1,477), both big endian.
  assign rec_push_valid = fill_valid && last_word;
  assign rec_push_slot = fill_slot;
  assign rec_push_buf = fill_buf;
  assign rec_push_data[HFH_REC_SLOT+:HFH_SLOT_W] = fill_slot;
  assign rec_push_data[HFH_REC_BUF] = fill_buf;
  assign rec_push_data[HFH_REC_POS+:HFH_FEC_POS_W] = fill_pos;
  assign rec_push_data[HFH_REC_LEN+:16] = {fill_data[7:0], fill_data[15:8]};
  assign rec_push_data[HFH_REC_CRC+:CRC_W] = {
    fill_data[23:16], fill_data[31:24], fill_data[39:32], fill_data[47:40]
  };
  assign rec_push_data[HFH_REC_NZ_ANY] = nonzero_any[fill_slot];
  assign rec_push_data[HFH_REC_NZ_LAST+:HFH_FEC_COL_W] = nonzero_last[fill_slot];

endmodule
