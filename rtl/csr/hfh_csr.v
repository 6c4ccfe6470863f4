// APB register file with tables, profiles, time counter, interrupts and reset sequencing.

module hfh_csr (
    clk,
    rst_n,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    prdata,
    pready,
    pslverr,
    irq,
    csr_enable,
    csr_clear,
    csr_quiesce,
    csr_tbl_addr,
    csr_tbl_port,
    csr_tbl_valid,
    csr_chan_prof,
    csr_chan_fec,
    csr_prof,
    csr_time,
    csr_chan_rst_valid,
    csr_chan_rst_channel,
    csr_stat_channel,
    csr_rec_unsolicited,
    csr_skew_window,
    csr_fec_wait,
    csr_gap_timeout,
    csr_retry_limit,
    csr_req_retry,
    csr_req_rate,
    csr_fec_b,
    csr_fec_settle,
    csr_block_timeout,
    csr_hold_timeout,
    csr_req_src_mac,
    csr_req_dst_mac,
    csr_req_src_addr,
    csr_req_src_port,
    csr_req_server_addr,
    csr_req_server_port,
    arb_chan_rst_busy,
    arb_stat_expect,
    arb_stat_state,
    rx_event,
    am_event,
    fx_event,
    hold_free_words,
    rx_hdr_valid,
    rx_hdr_channel,
    msg_idle,
    req_idle
);

  `include "hfh_defs.vh"
  `include "hfh_regs.vh"

  localparam TBL_ENTRIES = HFH_LINES * HFH_CHANNELS;
  localparam ADDR_W = 32;
  localparam PORT_W = 16;
  localparam WORD_W = 32;

  // Datapath reset states, encoded as {clear, quiesce}
  localparam [1:0] DP_IDLE = 2'b00;
  localparam [1:0] DP_QUIESCE = 2'b01;
  localparam [1:0] DP_CLEAR = 2'b11;
  localparam [3:0] DP_CLEAR_LAST = 4'd15;

  input wire clk;
  input wire rst_n;

  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [15:0] paddr;
  input wire [WORD_W-1:0] pwdata;
  output wire [WORD_W-1:0] prdata;
  output wire pready;
  output wire pslverr;
  output wire irq;

  output wire csr_enable;
  output wire csr_clear;
  output wire csr_quiesce;
  output wire [TBL_ENTRIES*ADDR_W-1:0] csr_tbl_addr;
  output wire [TBL_ENTRIES*PORT_W-1:0] csr_tbl_port;
  output wire [TBL_ENTRIES-1:0] csr_tbl_valid;
  output wire [HFH_CHANNELS*HFH_PROF_IDX_W-1:0] csr_chan_prof;
  output wire [HFH_CHANNELS-1:0] csr_chan_fec;
  output wire [HFH_PROFILES*HFH_PROF_W-1:0] csr_prof;
  output wire [HFH_TS_W-1:0] csr_time;
  output wire csr_chan_rst_valid;
  output wire [HFH_CH_W-1:0] csr_chan_rst_channel;
  output wire [HFH_CH_W-1:0] csr_stat_channel;
  output wire csr_rec_unsolicited;
  output wire [HFH_SKEW_WINDOW_W-1:0] csr_skew_window;
  output wire [HFH_FEC_WAIT_W-1:0] csr_fec_wait;
  output wire [HFH_GAP_TIMEOUT_W-1:0] csr_gap_timeout;
  output wire [HFH_RETRY_LIMIT_W-1:0] csr_retry_limit;
  output wire [HFH_REQ_RETRY_W-1:0] csr_req_retry;
  output wire [HFH_REQ_RATE_W-1:0] csr_req_rate;
  output wire [HFH_FEC_B_W-1:0] csr_fec_b;
  output wire [HFH_FEC_SETTLE_W-1:0] csr_fec_settle;
  output wire [HFH_BLOCK_TIMEOUT_W-1:0] csr_block_timeout;
  output wire [HFH_HOLD_TIMEOUT_W-1:0] csr_hold_timeout;
  output wire [HFH_MAC_W-1:0] csr_req_src_mac;
  output wire [HFH_MAC_W-1:0] csr_req_dst_mac;
  output wire [HFH_IP_ADDR_W-1:0] csr_req_src_addr;
  output wire [HFH_UDP_PORT_W-1:0] csr_req_src_port;
  output wire [HFH_PROFILES*HFH_IP_ADDR_W-1:0] csr_req_server_addr;
  output wire [HFH_PROFILES*HFH_UDP_PORT_W-1:0] csr_req_server_port;

  input wire arb_chan_rst_busy;
  input wire [HFH_SEQ_W-1:0] arb_stat_expect;
  input wire [7:0] arb_stat_state;
  input wire [HFH_LINES*HFH_RX_EV_N-1:0] rx_event;
  input wire [HFH_AM_EV_N*HFH_EV_CNT_W-1:0] am_event;
  input wire [HFH_FX_EV_N*HFH_EV_CNT_W-1:0] fx_event;
  input wire [HFH_HOLD_FREE_W-1:0] hold_free_words;
  input wire [HFH_LINES-1:0] rx_hdr_valid;
  input wire [HFH_LINES*HFH_CH_W-1:0] rx_hdr_channel;
  input wire msg_idle;
  input wire req_idle;

  // ADDRESS DECODE
  // Decoded in the setup phase from PADDR and registered for the access phase.
  wire [3:0] reg_word = paddr[5:2];  // control block word
  wire       unused_byte_lane = &{1'b0, paddr[1:0]};  // bits 1:0 are ignored
  wire       hit_control;
  wire       settings_rd_hit;
  wire       hit_settings;
  wire       hit_chan_cfg;
  wire       hit_prof;
  wire       hit_tbl;
  wire       hit_line_cnt;
  wire       hit_block_cnt;
  wire       hit_fx_cnt;
  wire       hit_stat;
  wire       hit_any;

  assign hit_control = (paddr[15:6] == 10'd0) && (reg_word <= 4'd10);
  assign hit_settings = (paddr[15:8] == 8'd0) && settings_rd_hit;
  assign hit_chan_cfg = (paddr[15:8] == HFH_REG_CHAN_CFG[15:8]);
  assign hit_prof = (paddr[15:8] == HFH_REG_PROF[15:8]) && (paddr[4:2] <= 3'd4);
  assign hit_tbl = (paddr[15:12] == HFH_REG_TBL[15:12]) && !paddr[9];
  assign hit_line_cnt = (paddr[15:8] == HFH_REG_LINE_CNT[15:8]) && (paddr[5:2] < HFH_LINE_CNT_N);
  assign hit_block_cnt = (paddr[15:6] == HFH_REG_BLOCK_CNT[15:6]) && (paddr[5:2] < HFH_BLOCK_CNT_N);
  assign hit_fx_cnt = (paddr[15:6] == HFH_REG_FX_CNT[15:6]) && (paddr[5:2] < HFH_FX_CNT_N);
  assign hit_stat = (paddr[15:10] == HFH_REG_CHAN_STAT[15:10]) && (paddr[3:2] != 2'd3);
  assign hit_any = hit_control | hit_settings | hit_chan_cfg | hit_prof | hit_tbl | hit_line_cnt |
      hit_block_cnt | hit_fx_cnt | hit_stat;

  // APB PHASES
  // A transfer starts at its setup phase, or at an access phase whose setup
  // phase fell in reset, so a master released earlier than the block never hangs.
  reg xfer_q;
  wire apb_access = psel & penable;
  wire apb_setup = psel & ~xfer_q;

  reg [8:0] addr_q;  // PADDR[11:10] and PADDR[8:2]
  reg write_q;
  reg sel_control_q;
  reg sel_chan_cfg_q;
  reg sel_prof_q;
  reg sel_tbl_q;
  reg sel_settings_q;
  reg stat_wait_q;
  reg pready_q;
  reg pslverr_q;
  reg [WORD_W-1:0] prdata_q;

  wire write_en = apb_access & pready_q & write_q & ~pslverr_q;

  // Write strobes
  wire wr_ctrl = write_en & sel_control_q & (addr_q[3:0] == HFH_REG_CTRL[5:2]);
  wire wr_chan_reset = write_en & sel_control_q & (addr_q[3:0] == HFH_REG_CHAN_RESET[5:2]);
  wire wr_time_inc = write_en & sel_control_q & (addr_q[3:0] == HFH_REG_TIME_INC[5:2]);
  wire wr_time_lo = write_en & sel_control_q & (addr_q[3:0] == HFH_REG_TIME_LO[5:2]);
  wire wr_time_hi = write_en & sel_control_q & (addr_q[3:0] == HFH_REG_TIME_HI[5:2]);
  wire wr_irq_status = write_en & sel_control_q & (addr_q[3:0] == HFH_REG_IRQ_STATUS[5:2]);
  wire wr_irq_enable = write_en & sel_control_q & (addr_q[3:0] == HFH_REG_IRQ_ENABLE[5:2]);
  wire wr_counter_clear = write_en & sel_control_q & (addr_q[3:0] == HFH_REG_COUNTER_CLEAR[5:2]);
  wire wr_chan_cfg = write_en & sel_chan_cfg_q;
  wire wr_prof = write_en & sel_prof_q;
  wire wr_tbl = write_en & sel_tbl_q;
  wire wr_settings = write_en & sel_settings_q;
  wire wr_stale_timeout = wr_settings & (addr_q[5:0] == HFH_REG_STALE_TIMEOUT[7:2]);

  // CONTROL STATE
  reg enable_q;
  reg rec_unsolicited_q;
  reg [1:0] dp_state_q;
  reg [3:0] dp_count_q;
  wire dp_done;
  reg [HFH_CH_W-1:0] chan_rst_channel_q;
  reg chan_rst_valid_q;
  reg chan_rst_wait_q;
  reg chan_busy_q;
  wire chan_busy;
  wire chan_done;
  wire dp_busy;

  assign dp_busy   = (dp_state_q != DP_IDLE);
  assign dp_done   = (dp_state_q == DP_CLEAR) && (dp_count_q == DP_CLEAR_LAST);
  assign chan_busy = chan_rst_wait_q | arb_chan_rst_busy;
  assign chan_done = chan_busy_q & ~chan_busy;

  // ENABLE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q          <= 1'b0;
      rec_unsolicited_q <= 1'b0;
    end else if (wr_ctrl) begin
      enable_q          <= pwdata[HFH_CTRL_ENABLE];
      rec_unsolicited_q <= pwdata[HFH_CTRL_REC_UNSOLICITED];
    end
  end

  // DATAPATH RESET SEQUENCER
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dp_state_q <= DP_IDLE;
      dp_count_q <= 4'd0;
    end else begin
      case (dp_state_q)
        DP_IDLE: begin
          if (wr_ctrl && pwdata[HFH_CTRL_SW_RESET]) begin
            dp_state_q <= DP_QUIESCE;
          end
        end
        DP_QUIESCE: begin
          if (msg_idle && req_idle) begin
            dp_state_q <= DP_CLEAR;
            dp_count_q <= 4'd0;
          end
        end
        DP_CLEAR: begin
          dp_count_q <= dp_count_q + 4'd1;
          if (dp_done) begin
            dp_state_q <= DP_IDLE;
          end
        end
        default: dp_state_q <= DP_IDLE;
      endcase
    end
  end

  // CHANNEL RESET
  // The wait flag covers the cycles between the write and the arbiter raising
  // its busy flag, so BUSY reads 1 from the write on.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chan_rst_channel_q <= {HFH_CH_W{1'b0}};
      chan_rst_valid_q   <= 1'b0;
      chan_rst_wait_q    <= 1'b0;
      chan_busy_q        <= 1'b0;
    end else begin
      chan_rst_valid_q <= 1'b0;
      chan_busy_q      <= chan_busy;
      if (arb_chan_rst_busy || csr_clear) begin
        chan_rst_wait_q <= 1'b0;
      end
      if (wr_chan_reset) begin
        chan_rst_channel_q <= pwdata[HFH_CHAN_RESET_CH_LSB+:HFH_CH_W];
        if (pwdata[HFH_CHAN_RESET_GO]) begin
          chan_rst_valid_q <= 1'b1;
          chan_rst_wait_q  <= 1'b1;
        end
      end
    end
  end

  // TIME COUNTER
  wire [WORD_W-1:0] time_inc;
  wire [WORD_W-1:0] time_hi_latch;
  wire rd_time_lo = apb_setup & ~pwrite & hit_control & (reg_word == HFH_REG_TIME_LO[5:2]);

  hfh_csr_time u_time (
      .clk          (clk),
      .rst_n        (rst_n),
      .wr_time_inc  (wr_time_inc),
      .wr_time_lo   (wr_time_lo),
      .wr_time_hi   (wr_time_hi),
      .wr_data      (pwdata),
      .rd_time_lo   (rd_time_lo),
      .time_inc     (time_inc),
      .time_count   (csr_time),
      .time_hi_latch(time_hi_latch)
  );


  // SETTINGS AND STALE CHANNELS
  wire [HFH_STALE_TIMEOUT_W-1:0] stale_timeout;
  wire [       HFH_CHANNELS-1:0] chan_stale;
  wire                           stale_set;
  wire [             WORD_W-1:0] settings_rd_data;

  hfh_csr_settings u_settings (
      .clk                (clk),
      .rst_n              (rst_n),
      .wr_valid           (wr_settings),
      .wr_word            (addr_q[5:0]),
      .wr_data            (pwdata),
      .rd_word            (paddr[7:2]),
      .rd_hit             (settings_rd_hit),
      .rd_data            (settings_rd_data),
      .hold_free_words    (hold_free_words),
      .chan_stale         (chan_stale),
      .csr_skew_window    (csr_skew_window),
      .csr_fec_wait       (csr_fec_wait),
      .csr_gap_timeout    (csr_gap_timeout),
      .csr_retry_limit    (csr_retry_limit),
      .csr_req_retry      (csr_req_retry),
      .csr_req_rate       (csr_req_rate),
      .csr_fec_b          (csr_fec_b),
      .csr_fec_settle     (csr_fec_settle),
      .csr_block_timeout  (csr_block_timeout),
      .csr_stale_timeout  (stale_timeout),
      .csr_hold_timeout   (csr_hold_timeout),
      .csr_req_src_mac    (csr_req_src_mac),
      .csr_req_dst_mac    (csr_req_dst_mac),
      .csr_req_src_addr   (csr_req_src_addr),
      .csr_req_src_port   (csr_req_src_port),
      .csr_req_server_addr(csr_req_server_addr),
      .csr_req_server_port(csr_req_server_port)
  );

  hfh_csr_stale u_stale (
      .clk          (clk),
      .rst_n        (rst_n),
      .stale_timeout(stale_timeout),
      .timeout_write(wr_stale_timeout),
      .hdr_valid    (rx_hdr_valid),
      .hdr_channel  (rx_hdr_channel),
      .chan_stale   (chan_stale),
      .stale_set    (stale_set)
  );

  // INTERRUPTS
  reg     [HFH_IRQ_N-1:0] irq_status_q;
  reg     [HFH_IRQ_N-1:0] irq_enable_q;
  reg                     irq_q;
  reg     [HFH_IRQ_N-1:0] irq_set;
  reg                     parse_error;
  integer                 line;

  always @* begin
    parse_error = 1'b0;
    for (line = 0; line < HFH_LINES; line = line + 1) begin
      parse_error = parse_error |
          (|(rx_event[line*HFH_RX_EV_N+:HFH_RX_EV_N] & HFH_PARSE_ERROR_EVENTS));
    end
    irq_set = {HFH_IRQ_N{1'b0}};
    irq_set[HFH_IRQ_DP_RESET_DONE] = dp_done;
    irq_set[HFH_IRQ_CHAN_RESET_DONE] = chan_done;
    irq_set[HFH_IRQ_HOLD_DROP] = |am_event[HFH_AM_EV_HOLD_DROP*HFH_EV_CNT_W+:HFH_EV_CNT_W];
    irq_set[HFH_IRQ_MSG_OVERFLOW] = |am_event[HFH_AM_EV_MSG_OVERFLOW*HFH_EV_CNT_W+:HFH_EV_CNT_W];
    irq_set[HFH_IRQ_PARSE_ERROR] = parse_error;
    irq_set[HFH_IRQ_CANCEL] = |am_event[HFH_AM_EV_CANCEL*HFH_EV_CNT_W+:HFH_EV_CNT_W];
    irq_set[HFH_IRQ_STALE] = stale_set;
    irq_set[HFH_IRQ_DECODE_FAIL] = |fx_event[HFH_FX_EV_DECODE_FAIL*HFH_EV_CNT_W+:HFH_EV_CNT_W];
    irq_set[HFH_IRQ_SLOT_SHORTAGE] = |fx_event[HFH_FX_EV_SLOT_SHORTAGE*HFH_EV_CNT_W+:HFH_EV_CNT_W];
  end

  // A new event wins over a clear of the same bit.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= {HFH_IRQ_N{1'b0}};
      irq_enable_q <= {HFH_IRQ_N{1'b0}};
      irq_q        <= 1'b0;
    end else begin
      if (wr_irq_status) begin
        irq_status_q <= (irq_status_q & ~pwdata[HFH_IRQ_N-1:0]) | irq_set;
      end else begin
        irq_status_q <= irq_status_q | irq_set;
      end
      if (wr_irq_enable) begin
        irq_enable_q <= pwdata[HFH_IRQ_N-1:0];
      end
      irq_q <= |(irq_status_q & irq_enable_q);
    end
  end

  // TABLES AND PROFILES
  wire [WORD_W-1:0] tables_rd_data;

  hfh_csr_tables u_tables (
      .clk          (clk),
      .rst_n        (rst_n),
      .wr_chan_cfg  (wr_chan_cfg),
      .wr_prof      (wr_prof),
      .wr_tbl       (wr_tbl),
      .wr_addr      (addr_q),
      .wr_data      (pwdata),
      .rd_addr      ({paddr[11:10], paddr[8:2]}),
      .rd_chan_cfg  (hit_chan_cfg),
      .rd_prof      (hit_prof),
      .rd_data      (tables_rd_data),
      .csr_tbl_addr (csr_tbl_addr),
      .csr_tbl_port (csr_tbl_port),
      .csr_tbl_valid(csr_tbl_valid),
      .csr_chan_prof(csr_chan_prof),
      .csr_chan_fec (csr_chan_fec),
      .csr_prof     (csr_prof)
  );

  // COUNTERS
  wire [WORD_W-1:0] count_rd_data;

  hfh_csr_counters u_counters (
      .clk        (clk),
      .rst_n      (rst_n),
      .count_clear(wr_counter_clear),
      .rx_event   (rx_event),
      .am_event   (am_event),
      .fx_event   (fx_event),
      .rd_block   (paddr[8]),
      .rd_fx      (paddr[7]),
      .rd_line    (paddr[7:6]),
      .rd_index   (paddr[5:2]),
      .rd_data    (count_rd_data)
  );

  // READ MUX
  reg [WORD_W-1:0] rd_data;

  always @* begin
    rd_data = {WORD_W{1'b0}};
    if (hit_control) begin
      case (reg_word)
        HFH_REG_ID[5:2]:         rd_data = HFH_ID_VALUE;
        HFH_REG_VERSION[5:2]:    rd_data = HFH_VERSION_VALUE;
        HFH_REG_CTRL[5:2]: begin
          rd_data[HFH_CTRL_ENABLE] = enable_q;
          rd_data[HFH_CTRL_SW_RESET] = dp_busy;
          rd_data[HFH_CTRL_REC_UNSOLICITED] = rec_unsolicited_q;
        end
        HFH_REG_STATUS[5:2]: begin
          rd_data[HFH_STATUS_DP_BUSY]   = dp_busy;
          rd_data[HFH_STATUS_CHAN_BUSY] = chan_busy;
        end
        HFH_REG_CHAN_RESET[5:2]: begin
          rd_data[HFH_CHAN_RESET_CH_LSB+:HFH_CH_W] = chan_rst_channel_q;
          rd_data[HFH_CHAN_RESET_GO]               = chan_busy;
        end
        HFH_REG_TIME_INC[5:2]:   rd_data = time_inc;
        HFH_REG_TIME_LO[5:2]:    rd_data = csr_time[WORD_W-1:0];
        HFH_REG_TIME_HI[5:2]:    rd_data = time_hi_latch;
        HFH_REG_IRQ_STATUS[5:2]: rd_data[HFH_IRQ_N-1:0] = irq_status_q;
        HFH_REG_IRQ_ENABLE[5:2]: rd_data[HFH_IRQ_N-1:0] = irq_enable_q;
        default:                 rd_data = {WORD_W{1'b0}};
      endcase
    end else if (hit_chan_cfg || hit_prof || hit_tbl) begin
      rd_data = tables_rd_data;
    end else if (hit_settings) begin
      rd_data = settings_rd_data;
    end else if (hit_line_cnt || hit_block_cnt || hit_fx_cnt) begin
      rd_data = count_rd_data;
    end
  end

  // Channel status arrives one cycle after the setup phase and is registered
  // in a wait state.
  reg [WORD_W-1:0] stat_data;

  always @* begin
    stat_data = {WORD_W{1'b0}};
    case (addr_q[1:0])
      2'd0: stat_data = arb_stat_expect[WORD_W-1:0];
      2'd1: stat_data = arb_stat_expect[HFH_SEQ_W-1:WORD_W];
      default: stat_data[HFH_CHAN_STATE_W-1:0] = arb_stat_state[HFH_CHAN_STATE_W-1:0];
    endcase
  end

  // APB RESPONSE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xfer_q <= 1'b0;
    end else if (apb_setup) begin
      xfer_q <= 1'b1;
    end else if (apb_access && pready_q) begin
      xfer_q <= 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      addr_q         <= 9'd0;
      write_q        <= 1'b0;
      sel_control_q  <= 1'b0;
      sel_chan_cfg_q <= 1'b0;
      sel_prof_q     <= 1'b0;
      sel_tbl_q      <= 1'b0;
      sel_settings_q <= 1'b0;
      stat_wait_q    <= 1'b0;
      pready_q       <= 1'b0;
      pslverr_q      <= 1'b0;
      prdata_q       <= {WORD_W{1'b0}};
    end else if (apb_setup) begin
      addr_q <= {paddr[11:10], paddr[8:2]};
      write_q <= pwrite;
      sel_control_q <= hit_control;
      sel_chan_cfg_q <= hit_chan_cfg;
      sel_prof_q <= hit_prof;
      sel_tbl_q <= hit_tbl;
      sel_settings_q <= hit_settings;
      stat_wait_q <= hit_stat & ~pwrite;
      pready_q <= ~(hit_stat & ~pwrite);
      pslverr_q      <= ~hit_any | (pwrite & hit_control &
                        (reg_word == HFH_REG_CHAN_RESET[5:2]) & chan_busy);
      prdata_q <= pwrite ? {WORD_W{1'b0}} : rd_data;
    end else if (apb_access && stat_wait_q) begin
      stat_wait_q <= 1'b0;
      pready_q    <= 1'b1;
      prdata_q    <= stat_data;
    end else begin
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
    end
  end

  // OUTPUTS
  assign prdata               = prdata_q;
  assign pready               = pready_q;
  assign pslverr              = pslverr_q;
  assign irq                  = irq_q;
  assign csr_enable           = enable_q;
  assign csr_clear            = dp_state_q[1];
  assign csr_quiesce          = dp_state_q[0];
  assign csr_chan_rst_valid   = chan_rst_valid_q;
  assign csr_chan_rst_channel = chan_rst_channel_q;
  assign csr_stat_channel     = paddr[9:4];
  assign csr_rec_unsolicited  = rec_unsolicited_q;

endmodule
