// Settings registers of the gap, FEC, hold and request units.

module hfh_csr_settings (
    clk,
    rst_n,
    wr_valid,
    wr_word,
    wr_data,
    rd_word,
    rd_hit,
    rd_data,
    hold_free_words,
    chan_stale,
    csr_skew_window,
    csr_fec_wait,
    csr_gap_timeout,
    csr_retry_limit,
    csr_req_retry,
    csr_req_rate,
    csr_fec_b,
    csr_fec_settle,
    csr_block_timeout,
    csr_stale_timeout,
    csr_hold_timeout,
    csr_req_src_mac,
    csr_req_dst_mac,
    csr_req_src_addr,
    csr_req_src_port,
    csr_req_server_addr,
    csr_req_server_port
);

  `include "hfh_defs.vh"
  `include "hfh_regs.vh"

  localparam WORD_W = 32;
  localparam INDEX_W = 6;  // byte address bits 7:2

  // Word indexes of the registers
  localparam [INDEX_W-1:0] W_SKEW_WINDOW = HFH_REG_SKEW_WINDOW[7:2];
  localparam [INDEX_W-1:0] W_FEC_WAIT = HFH_REG_FEC_WAIT[7:2];
  localparam [INDEX_W-1:0] W_GAP_TIMEOUT = HFH_REG_GAP_TIMEOUT[7:2];
  localparam [INDEX_W-1:0] W_RETRY_LIMIT = HFH_REG_RETRY_LIMIT[7:2];
  localparam [INDEX_W-1:0] W_REQ_RETRY = HFH_REG_REQ_RETRY[7:2];
  localparam [INDEX_W-1:0] W_REQ_RATE = HFH_REG_REQ_RATE[7:2];
  localparam [INDEX_W-1:0] W_FEC_B = HFH_REG_FEC_B[7:2];
  localparam [INDEX_W-1:0] W_FEC_SETTLE = HFH_REG_FEC_SETTLE[7:2];
  localparam [INDEX_W-1:0] W_BLOCK_TIMEOUT = HFH_REG_BLOCK_TIMEOUT[7:2];
  localparam [INDEX_W-1:0] W_STALE_TIMEOUT = HFH_REG_STALE_TIMEOUT[7:2];
  localparam [INDEX_W-1:0] W_CHAN_STALE_LO = HFH_REG_CHAN_STALE_LO[7:2];
  localparam [INDEX_W-1:0] W_CHAN_STALE_HI = HFH_REG_CHAN_STALE_HI[7:2];
  localparam [INDEX_W-1:0] W_HOLD_TIMEOUT = HFH_REG_HOLD_TIMEOUT[7:2];
  localparam [INDEX_W-1:0] W_HOLD_FREE = HFH_REG_HOLD_FREE[7:2];
  localparam [INDEX_W-1:0] W_SRC_MAC_LO = HFH_REG_REQ_SRC_MAC_LO[7:2];
  localparam [INDEX_W-1:0] W_SRC_MAC_HI = HFH_REG_REQ_SRC_MAC_HI[7:2];
  localparam [INDEX_W-1:0] W_DST_MAC_LO = HFH_REG_REQ_DST_MAC_LO[7:2];
  localparam [INDEX_W-1:0] W_DST_MAC_HI = HFH_REG_REQ_DST_MAC_HI[7:2];
  localparam [INDEX_W-1:0] W_SRC_ADDR = HFH_REG_REQ_SRC_ADDR[7:2];
  localparam [INDEX_W-1:0] W_SRC_PORT = HFH_REG_REQ_SRC_PORT[7:2];
  localparam [INDEX_W-1:0] W_SERVER_FIRST = HFH_REG_REQ_SERVER[7:2];
  localparam [INDEX_W-1:0] W_LAST = HFH_REG_SETTINGS_LAST[7:2];
  localparam MAC_HI_W = HFH_MAC_W - WORD_W;

  input wire clk;
  input wire rst_n;
  input wire wr_valid;
  input wire [INDEX_W-1:0] wr_word;
  input wire [WORD_W-1:0] wr_data;
  input wire [INDEX_W-1:0] rd_word;
  output wire rd_hit;
  output reg [WORD_W-1:0] rd_data;
  input wire [HFH_HOLD_FREE_W-1:0] hold_free_words;
  input wire [HFH_CHANNELS-1:0] chan_stale;

  output reg [HFH_SKEW_WINDOW_W-1:0] csr_skew_window;
  output reg [HFH_FEC_WAIT_W-1:0] csr_fec_wait;
  output reg [HFH_GAP_TIMEOUT_W-1:0] csr_gap_timeout;
  output reg [HFH_RETRY_LIMIT_W-1:0] csr_retry_limit;
  output reg [HFH_REQ_RETRY_W-1:0] csr_req_retry;
  output reg [HFH_REQ_RATE_W-1:0] csr_req_rate;
  output reg [HFH_FEC_B_W-1:0] csr_fec_b;
  output reg [HFH_FEC_SETTLE_W-1:0] csr_fec_settle;
  output reg [HFH_BLOCK_TIMEOUT_W-1:0] csr_block_timeout;
  output reg [HFH_STALE_TIMEOUT_W-1:0] csr_stale_timeout;
  output reg [HFH_HOLD_TIMEOUT_W-1:0] csr_hold_timeout;
  output reg [HFH_MAC_W-1:0] csr_req_src_mac;
  output reg [HFH_MAC_W-1:0] csr_req_dst_mac;
  output reg [HFH_IP_ADDR_W-1:0] csr_req_src_addr;
  output reg [HFH_UDP_PORT_W-1:0] csr_req_src_port;
  output reg [HFH_PROFILES*HFH_IP_ADDR_W-1:0] csr_req_server_addr;
  output reg [HFH_PROFILES*HFH_UDP_PORT_W-1:0] csr_req_server_port;

  assign rd_hit = (rd_word >= W_SKEW_WINDOW) && (rd_word <= W_LAST);

  // SCALAR SETTINGS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_skew_window   <= HFH_RST_SKEW_WINDOW[HFH_SKEW_WINDOW_W-1:0];
      csr_fec_wait      <= HFH_RST_FEC_WAIT[HFH_FEC_WAIT_W-1:0];
      csr_gap_timeout   <= HFH_RST_GAP_TIMEOUT[HFH_GAP_TIMEOUT_W-1:0];
      csr_retry_limit   <= HFH_RST_RETRY_LIMIT[HFH_RETRY_LIMIT_W-1:0];
      csr_req_retry     <= HFH_RST_REQ_RETRY[HFH_REQ_RETRY_W-1:0];
      csr_req_rate      <= HFH_RST_REQ_RATE[HFH_REQ_RATE_W-1:0];
      csr_fec_b         <= HFH_RST_FEC_B[HFH_FEC_B_W-1:0];
      csr_fec_settle    <= HFH_RST_FEC_SETTLE[HFH_FEC_SETTLE_W-1:0];
      csr_block_timeout <= HFH_RST_BLOCK_TIMEOUT[HFH_BLOCK_TIMEOUT_W-1:0];
      csr_stale_timeout <= HFH_RST_STALE_TIMEOUT[HFH_STALE_TIMEOUT_W-1:0];
      csr_hold_timeout  <= HFH_RST_HOLD_TIMEOUT[HFH_HOLD_TIMEOUT_W-1:0];
      csr_req_src_mac   <= {HFH_MAC_W{1'b0}};
      csr_req_dst_mac   <= {HFH_MAC_W{1'b0}};
      csr_req_src_addr  <= {HFH_IP_ADDR_W{1'b0}};
      csr_req_src_port  <= {HFH_UDP_PORT_W{1'b0}};
    end else if (wr_valid) begin
      case (wr_word)
        W_SKEW_WINDOW:   csr_skew_window <= wr_data[HFH_SKEW_WINDOW_W-1:0];
        W_FEC_WAIT:      csr_fec_wait <= wr_data[HFH_FEC_WAIT_W-1:0];
        W_GAP_TIMEOUT:   csr_gap_timeout <= wr_data[HFH_GAP_TIMEOUT_W-1:0];
        W_RETRY_LIMIT:   csr_retry_limit <= wr_data[HFH_RETRY_LIMIT_W-1:0];
        W_REQ_RETRY:     csr_req_retry <= wr_data[HFH_REQ_RETRY_W-1:0];
        W_REQ_RATE:      csr_req_rate <= wr_data[HFH_REQ_RATE_W-1:0];
        W_FEC_B:         csr_fec_b <= wr_data[HFH_FEC_B_W-1:0];
        W_FEC_SETTLE:    csr_fec_settle <= wr_data[HFH_FEC_SETTLE_W-1:0];
        W_BLOCK_TIMEOUT: csr_block_timeout <= wr_data[HFH_BLOCK_TIMEOUT_W-1:0];
        W_STALE_TIMEOUT: csr_stale_timeout <= wr_data[HFH_STALE_TIMEOUT_W-1:0];
        W_HOLD_TIMEOUT:  csr_hold_timeout <= wr_data[HFH_HOLD_TIMEOUT_W-1:0];
        W_SRC_MAC_LO:    csr_req_src_mac[WORD_W-1:0] <= wr_data;
        W_SRC_MAC_HI:    csr_req_src_mac[HFH_MAC_W-1:WORD_W] <= wr_data[MAC_HI_W-1:0];
        W_DST_MAC_LO:    csr_req_dst_mac[WORD_W-1:0] <= wr_data;
        W_DST_MAC_HI:    csr_req_dst_mac[HFH_MAC_W-1:WORD_W] <= wr_data[MAC_HI_W-1:0];
        W_SRC_ADDR:      csr_req_src_addr <= wr_data;
        W_SRC_PORT:      csr_req_src_port <= wr_data[HFH_UDP_PORT_W-1:0];
        default:         ;
      endcase
    end
  end

  // RECOVERY SERVERS
  genvar gi;
  generate
    for (gi = 0; gi < HFH_PROFILES; gi = gi + 1) begin : g_server
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          csr_req_server_addr[gi*HFH_IP_ADDR_W+:HFH_IP_ADDR_W]   <= {HFH_IP_ADDR_W{1'b0}};
          csr_req_server_port[gi*HFH_UDP_PORT_W+:HFH_UDP_PORT_W] <= {HFH_UDP_PORT_W{1'b0}};
        end else if (wr_valid && (wr_word == W_SERVER_FIRST + 2 * gi)) begin
          csr_req_server_addr[gi*HFH_IP_ADDR_W+:HFH_IP_ADDR_W] <= wr_data;
        end else if (wr_valid && (wr_word == W_SERVER_FIRST + 2 * gi + 1)) begin
          csr_req_server_port[gi*HFH_UDP_PORT_W+:HFH_UDP_PORT_W] <= wr_data[HFH_UDP_PORT_W-1:0];
        end
      end
    end
  endgenerate

  // READ MUX
  wire [HFH_PROF_IDX_W-1:0] server_index = rd_word[HFH_PROF_IDX_W:1];

  always @* begin
    rd_data = {WORD_W{1'b0}};
    case (rd_word)
      W_SKEW_WINDOW:   rd_data[HFH_SKEW_WINDOW_W-1:0] = csr_skew_window;
      W_FEC_WAIT:      rd_data[HFH_FEC_WAIT_W-1:0] = csr_fec_wait;
      W_GAP_TIMEOUT:   rd_data[HFH_GAP_TIMEOUT_W-1:0] = csr_gap_timeout;
      W_RETRY_LIMIT:   rd_data[HFH_RETRY_LIMIT_W-1:0] = csr_retry_limit;
      W_REQ_RETRY:     rd_data[HFH_REQ_RETRY_W-1:0] = csr_req_retry;
      W_REQ_RATE:      rd_data[HFH_REQ_RATE_W-1:0] = csr_req_rate;
      W_FEC_B:         rd_data[HFH_FEC_B_W-1:0] = csr_fec_b;
      W_FEC_SETTLE:    rd_data[HFH_FEC_SETTLE_W-1:0] = csr_fec_settle;
      W_BLOCK_TIMEOUT: rd_data[HFH_BLOCK_TIMEOUT_W-1:0] = csr_block_timeout;
      W_STALE_TIMEOUT: rd_data = csr_stale_timeout;
      W_CHAN_STALE_LO: rd_data = chan_stale[WORD_W-1:0];
      W_CHAN_STALE_HI: rd_data = chan_stale[HFH_CHANNELS-1:WORD_W];
      W_HOLD_TIMEOUT:  rd_data[HFH_HOLD_TIMEOUT_W-1:0] = csr_hold_timeout;
      W_HOLD_FREE:     rd_data[HFH_HOLD_FREE_W-1:0] = hold_free_words;
      W_SRC_MAC_LO:    rd_data = csr_req_src_mac[WORD_W-1:0];
      W_SRC_MAC_HI:    rd_data[MAC_HI_W-1:0] = csr_req_src_mac[HFH_MAC_W-1:WORD_W];
      W_DST_MAC_LO:    rd_data = csr_req_dst_mac[WORD_W-1:0];
      W_DST_MAC_HI:    rd_data[MAC_HI_W-1:0] = csr_req_dst_mac[HFH_MAC_W-1:WORD_W];
      W_SRC_ADDR:      rd_data = csr_req_src_addr;
      W_SRC_PORT:      rd_data[HFH_UDP_PORT_W-1:0] = csr_req_src_port;
      default: begin
        if (rd_hit && !rd_word[0]) begin
          rd_data = csr_req_server_addr[server_index*HFH_IP_ADDR_W+:HFH_IP_ADDR_W];
        end else if (rd_hit) begin
          rd_data[HFH_UDP_PORT_W-1:0] =
              csr_req_server_port[server_index*HFH_UDP_PORT_W+:HFH_UDP_PORT_W];
        end
      end
    endcase
  end

endmodule
