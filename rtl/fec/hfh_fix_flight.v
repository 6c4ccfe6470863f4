// Issued words of the correction datapath, from the syndrome read to the buffer write.

module hfh_fix_flight (
    clk,
    rst_n,
    clear,
    word_valid,
    word_slot,
    word_pos,
    word_index,
    word_buf,
    word_wgt,
    word_sus_en,
    word_sus_bytes,
    word_pair_en,
    word_pair_ok,
    iss_valid,
    iss_slot,
    iss_pos,
    iss_word,
    iss_buf,
    iss_wgt,
    iss_sus_en,
    iss_sus_bytes,
    iss_pair_en,
    iss_pair_ok,
    in_flight
);

  `include "hfh_defs.vh"
  `include "hfh_fec_defs.vh"

  localparam SLOTS = HFH_SLOTS;
  localparam POS_W = HFH_FEC_POS_W;
  localparam WORD_W = HFH_SYN_WORD_IDX_W;
  localparam WGT_W = HFH_FEC_WGT_W;
  localparam TERMS = HFH_SYN_PER_COL;
  localparam LAT = HFH_FEC_SYN_RD_LAT;
  localparam FLIGHT = LAT + 2;  // issue to buffer write

  input wire clk;
  input wire rst_n;
  input wire clear;

  // Word issued this cycle
  input wire word_valid;
  input wire [HFH_SLOT_W-1:0] word_slot;
  input wire [POS_W-1:0] word_pos;
  input wire [WORD_W-1:0] word_index;
  input wire word_buf;
  input wire [WGT_W-1:0] word_wgt;
  input wire word_sus_en;
  input wire [HFH_DATA_W-1:0] word_sus_bytes;
  input wire word_pair_en;
  input wire [TERMS-2:0] word_pair_ok;

  // Issued word, aligned with the syndrome read data
  output wire iss_valid;
  output wire [HFH_SLOT_W-1:0] iss_slot;
  output wire [POS_W-1:0] iss_pos;
  output wire [WORD_W-1:0] iss_word;
  output wire iss_buf;
  output wire [WGT_W-1:0] iss_wgt;
  output wire iss_sus_en;
  output wire [HFH_DATA_W-1:0] iss_sus_bytes;
  output wire iss_pair_en;
  output wire [TERMS-2:0] iss_pair_ok;

  output reg [SLOTS-1:0] in_flight;

  // READ LATENCY PIPE
  reg [LAT-1:0] pipe_valid;
  reg [HFH_SLOT_W-1:0] pipe_slot[0:LAT-1];
  reg [POS_W-1:0] pipe_pos[0:LAT-1];
  reg [WORD_W-1:0] pipe_word[0:LAT-1];
  reg [LAT-1:0] pipe_buf;
  reg [WGT_W-1:0] pipe_wgt[0:LAT-1];
  reg [LAT-1:0] pipe_sus_en;
  reg [HFH_DATA_W-1:0] pipe_sus_bytes[0:LAT-1];
  reg [LAT-1:0] pipe_pair_en;
  reg [TERMS-2:0] pipe_pair_ok[0:LAT-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_valid <= {LAT{1'b0}};
    end else if (clear) begin
      pipe_valid <= {LAT{1'b0}};
    end else begin
      pipe_valid <= {pipe_valid[LAT-2:0], word_valid};
    end
  end

  always @(posedge clk) begin : issue_pipe
    integer k;
    pipe_slot[0] <= word_slot;
    pipe_pos[0] <= word_pos;
    pipe_word[0] <= word_index;
    pipe_buf[0] <= word_buf;
    pipe_wgt[0] <= word_wgt;
    pipe_sus_en[0] <= word_sus_en;
    pipe_sus_bytes[0] <= word_sus_bytes;
    pipe_pair_en[0] <= word_pair_en;
    pipe_pair_ok[0] <= word_pair_ok;
    for (k = 1; k < LAT; k = k + 1) begin
      pipe_slot[k] <= pipe_slot[k-1];
      pipe_pos[k] <= pipe_pos[k-1];
      pipe_word[k] <= pipe_word[k-1];
      pipe_buf[k] <= pipe_buf[k-1];
      pipe_wgt[k] <= pipe_wgt[k-1];
      pipe_sus_en[k] <= pipe_sus_en[k-1];
      pipe_sus_bytes[k] <= pipe_sus_bytes[k-1];
      pipe_pair_en[k] <= pipe_pair_en[k-1];
      pipe_pair_ok[k] <= pipe_pair_ok[k-1];
    end
  end

  assign iss_valid = pipe_valid[LAT-1];
  assign iss_slot = pipe_slot[LAT-1];
  assign iss_pos = pipe_pos[LAT-1];
  assign iss_word = pipe_word[LAT-1];
  assign iss_buf = pipe_buf[LAT-1];
  assign iss_wgt = pipe_wgt[LAT-1];
  assign iss_sus_en = pipe_sus_en[LAT-1];
  assign iss_sus_bytes = pipe_sus_bytes[LAT-1];
  assign iss_pair_en = pipe_pair_en[LAT-1];
  assign iss_pair_ok = pipe_pair_ok[LAT-1];

  // SLOTS IN FLIGHT
  reg [FLIGHT-1:0] flight_valid;
  reg [HFH_SLOT_W-1:0] flight_slot[0:FLIGHT-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_valid <= {FLIGHT{1'b0}};
    end else if (clear) begin
      flight_valid <= {FLIGHT{1'b0}};
    end else begin
      flight_valid <= {flight_valid[FLIGHT-2:0], word_valid};
    end
  end

  always @(posedge clk) begin : flight_slots
    integer k;
    flight_slot[0] <= word_slot;
    for (k = 1; k < FLIGHT; k = k + 1) flight_slot[k] <= flight_slot[k-1];
  end

  always @* begin : flight_mask
    integer k;
    in_flight = {SLOTS{1'b0}};
    for (k = 0; k < FLIGHT; k = k + 1) begin
      if (flight_valid[k]) in_flight[flight_slot[k]] = 1'b1;
    end
  end

endmodule
