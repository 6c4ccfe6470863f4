// Channel tables, channel configuration and venue profiles of the register unit.

module hfh_csr_tables (
    clk,
    rst_n,
    wr_chan_cfg,
    wr_prof,
    wr_tbl,
    wr_addr,
    wr_data,
    rd_addr,
    rd_chan_cfg,
    rd_prof,
    rd_data,
    csr_tbl_addr,
    csr_tbl_port,
    csr_tbl_valid,
    csr_chan_prof,
    csr_chan_fec,
    csr_prof
);

  `include "hfh_defs.vh"
  `include "hfh_regs.vh"

  localparam TBL_ENTRIES = HFH_LINES * HFH_CHANNELS;
  localparam TBL_IDX_W = HFH_LINE_W + HFH_CH_W;
  localparam ADDR_W = 32;
  localparam PORT_W = 16;
  localparam WORD_W = 32;

  input wire clk;
  input wire rst_n;

  input wire wr_chan_cfg;
  input wire wr_prof;
  input wire wr_tbl;
  input wire [8:0] wr_addr;  // PADDR[11:10] and PADDR[8:2] of the setup phase
  input wire [WORD_W-1:0] wr_data;

  input wire [8:0] rd_addr;  // PADDR[11:10] and PADDR[8:2] in the setup phase
  input wire rd_chan_cfg;
  input wire rd_prof;  // a table read otherwise
  output reg [WORD_W-1:0] rd_data;

  output wire [TBL_ENTRIES*ADDR_W-1:0] csr_tbl_addr;
  output wire [TBL_ENTRIES*PORT_W-1:0] csr_tbl_port;
  output wire [TBL_ENTRIES-1:0] csr_tbl_valid;
  output wire [HFH_CHANNELS*HFH_PROF_IDX_W-1:0] csr_chan_prof;
  output wire [HFH_CHANNELS-1:0] csr_chan_fec;
  output wire [HFH_PROFILES*HFH_PROF_W-1:0] csr_prof;

  // PROFILE PACKING
  function [HFH_PROF_W-1:0] prof_write;
    input [HFH_PROF_W-1:0] prof;
    input [2:0] field;
    input [WORD_W-1:0] data;
    begin
      prof_write = prof;
      case (field)
        3'd0: begin
          prof_write[HFH_PF_SESS_OFF+:8] = data[HFH_PROF_OFF_LSB+:8];
          prof_write[HFH_PF_SESS_W+:4]   = data[HFH_PROF_WIDTH_LSB+:4];
        end
        3'd1: begin
          prof_write[HFH_PF_SEQ_OFF+:8] = data[HFH_PROF_OFF_LSB+:8];
          prof_write[HFH_PF_SEQ_W+:4]   = data[HFH_PROF_WIDTH_LSB+:4];
          prof_write[HFH_PF_SEQ_LE]     = data[HFH_PROF_LE];
        end
        3'd2: begin
          prof_write[HFH_PF_CNT_OFF+:8] = data[HFH_PROF_OFF_LSB+:8];
          prof_write[HFH_PF_CNT_W+:2]   = data[HFH_PROF_WIDTH_LSB+:2];
          prof_write[HFH_PF_CNT_LE]     = data[HFH_PROF_LE];
        end
        3'd3: begin
          prof_write[HFH_PF_MSG_OFF+:8] = data[HFH_PROF_OFF_LSB+:8];
          prof_write[HFH_PF_LEN_W+:2]   = data[HFH_PROF_WIDTH_LSB+:2];
          prof_write[HFH_PF_LEN_LE]     = data[HFH_PROF_LE];
          prof_write[HFH_PF_LEN_INCL]   = data[HFH_PROF_LEN_INCL];
        end
        3'd4: begin
          prof_write[HFH_PF_EOS_VAL+:16] = data[HFH_PROF_EOS_VAL_LSB+:16];
          prof_write[HFH_PF_EOS_EN]      = data[HFH_PROF_EOS_EN];
        end
        default: ;
      endcase
    end
  endfunction

  function [WORD_W-1:0] prof_read;
    input [HFH_PROF_W-1:0] prof;
    input [2:0] field;
    begin
      prof_read = {WORD_W{1'b0}};
      case (field)
        3'd0: begin
          prof_read[HFH_PROF_OFF_LSB+:8]   = prof[HFH_PF_SESS_OFF+:8];
          prof_read[HFH_PROF_WIDTH_LSB+:4] = prof[HFH_PF_SESS_W+:4];
        end
        3'd1: begin
          prof_read[HFH_PROF_OFF_LSB+:8]   = prof[HFH_PF_SEQ_OFF+:8];
          prof_read[HFH_PROF_WIDTH_LSB+:4] = prof[HFH_PF_SEQ_W+:4];
          prof_read[HFH_PROF_LE]           = prof[HFH_PF_SEQ_LE];
        end
        3'd2: begin
          prof_read[HFH_PROF_OFF_LSB+:8]   = prof[HFH_PF_CNT_OFF+:8];
          prof_read[HFH_PROF_WIDTH_LSB+:2] = prof[HFH_PF_CNT_W+:2];
          prof_read[HFH_PROF_LE]           = prof[HFH_PF_CNT_LE];
        end
        3'd3: begin
          prof_read[HFH_PROF_OFF_LSB+:8]   = prof[HFH_PF_MSG_OFF+:8];
          prof_read[HFH_PROF_WIDTH_LSB+:2] = prof[HFH_PF_LEN_W+:2];
          prof_read[HFH_PROF_LE]           = prof[HFH_PF_LEN_LE];
          prof_read[HFH_PROF_LEN_INCL]     = prof[HFH_PF_LEN_INCL];
        end
        3'd4: begin
          prof_read[HFH_PROF_EOS_VAL_LSB+:16] = prof[HFH_PF_EOS_VAL+:16];
          prof_read[HFH_PROF_EOS_EN]          = prof[HFH_PF_EOS_EN];
        end
        default: ;
      endcase
    end
  endfunction

  function [HFH_PROF_W-1:0] prof_reset;
    input integer unused_arg;
    begin
      prof_reset = {HFH_PROF_W{1'b0}};
      prof_reset = prof_write(prof_reset, 3'd0, HFH_RST_PROF_SESSION);
      prof_reset = prof_write(prof_reset, 3'd1, HFH_RST_PROF_SEQ);
      prof_reset = prof_write(prof_reset, 3'd2, HFH_RST_PROF_COUNT);
      prof_reset = prof_write(prof_reset, 3'd3, HFH_RST_PROF_MSG);
      prof_reset = prof_write(prof_reset, 3'd4, HFH_RST_PROF_EOS);
    end
  endfunction

  localparam [HFH_PROF_W-1:0] PROF_RESET = prof_reset(0);

  // CHANNEL CONFIGURATION
  reg [HFH_CHANNELS*HFH_PROF_IDX_W-1:0] chan_prof_q;
  reg [               HFH_CHANNELS-1:0] chan_fec_q;

  genvar gi;
  generate
    for (gi = 0; gi < HFH_CHANNELS; gi = gi + 1) begin : g_chan
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          chan_prof_q[gi*HFH_PROF_IDX_W+:HFH_PROF_IDX_W] <= {HFH_PROF_IDX_W{1'b0}};
          chan_fec_q[gi]                                 <= 1'b0;
        end else if (wr_chan_cfg && (wr_addr[5:0] == gi)) begin
          chan_prof_q[gi*HFH_PROF_IDX_W+:HFH_PROF_IDX_W] <=
              wr_data[HFH_CHAN_CFG_PROF_LSB+:HFH_PROF_IDX_W];
          chan_fec_q[gi] <= wr_data[HFH_CHAN_CFG_FEC_EN];
        end
      end
    end
  endgenerate

  // PROFILES
  reg [HFH_PROFILES*HFH_PROF_W-1:0] prof_q;

  generate
    for (gi = 0; gi < HFH_PROFILES; gi = gi + 1) begin : g_prof
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          prof_q[gi*HFH_PROF_W+:HFH_PROF_W] <= PROF_RESET;
        end else if (wr_prof && (wr_addr[5:3] == gi)) begin
          prof_q[gi*HFH_PROF_W+:HFH_PROF_W] <=
              prof_write(prof_q[gi*HFH_PROF_W+:HFH_PROF_W], wr_addr[2:0], wr_data);
        end
      end
    end
  endgenerate

  // CHANNEL TABLES
  reg  [TBL_ENTRIES*ADDR_W-1:0] tbl_addr_q;
  reg  [TBL_ENTRIES*PORT_W-1:0] tbl_port_q;
  reg  [       TBL_ENTRIES-1:0] tbl_valid_q;
  wire [         TBL_IDX_W-1:0] tbl_wr_index = {wr_addr[8:7], wr_addr[6:1]};

  generate
    for (gi = 0; gi < TBL_ENTRIES; gi = gi + 1) begin : g_tbl
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          tbl_addr_q[gi*ADDR_W+:ADDR_W] <= {ADDR_W{1'b0}};
          tbl_port_q[gi*PORT_W+:PORT_W] <= {PORT_W{1'b0}};
          tbl_valid_q[gi]               <= 1'b0;
        end else if (wr_tbl && (tbl_wr_index == gi)) begin
          if (wr_addr[0]) begin
            tbl_port_q[gi*PORT_W+:PORT_W] <= wr_data[HFH_TBL_PORT_LSB+:PORT_W];
            tbl_valid_q[gi]               <= wr_data[HFH_TBL_VALID];
          end else begin
            tbl_addr_q[gi*ADDR_W+:ADDR_W] <= wr_data;
          end
        end
      end
    end
  endgenerate

  // READ
  wire [          5:0] cfg_channel = rd_addr[5:0];
  wire [TBL_IDX_W-1:0] tbl_rd_index = {rd_addr[8:7], rd_addr[6:1]};

  always @* begin
    rd_data = {WORD_W{1'b0}};
    if (rd_chan_cfg) begin
      rd_data[HFH_CHAN_CFG_PROF_LSB+:HFH_PROF_IDX_W] =
          chan_prof_q[cfg_channel*HFH_PROF_IDX_W+:HFH_PROF_IDX_W];
      rd_data[HFH_CHAN_CFG_FEC_EN] = chan_fec_q[cfg_channel];
    end else if (rd_prof) begin
      rd_data = prof_read(prof_q[rd_addr[5:3]*HFH_PROF_W+:HFH_PROF_W], rd_addr[2:0]);
    end else if (rd_addr[0]) begin
      rd_data[HFH_TBL_PORT_LSB+:PORT_W] = tbl_port_q[tbl_rd_index*PORT_W+:PORT_W];
      rd_data[HFH_TBL_VALID]            = tbl_valid_q[tbl_rd_index];
    end else begin
      rd_data = tbl_addr_q[tbl_rd_index*ADDR_W+:ADDR_W];
    end
  end

  // OUTPUTS
  assign csr_tbl_addr  = tbl_addr_q;
  assign csr_tbl_port  = tbl_port_q;
  assign csr_tbl_valid = tbl_valid_q;
  assign csr_chan_prof = chan_prof_q;
  assign csr_chan_fec  = chan_fec_q;
  assign csr_prof      = prof_q;

endmodule
