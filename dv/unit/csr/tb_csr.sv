// APB testbench for hfh_csr with a register model and a stub arbiter.

`timescale 1ns / 1ps

module tb_csr;

  `include "hfh_defs.vh"

  localparam int LINES = 4;
  localparam int CHANNELS = 64;
  localparam int LINE_COUNTERS = 14;
  localparam int BLOCK_COUNTERS = 13;
  localparam int FX_COUNTERS = 14;
  localparam int FX_EV_W = HFH_FX_EV_N * HFH_EV_CNT_W;
  localparam int SETTING_WORDS = 48;  // word indexes 12 to 47 are the settings block
  localparam int RX_EV_W = LINES * HFH_RX_EV_N;
  localparam int AM_EV_W = HFH_AM_EV_N * HFH_EV_CNT_W;

  // REGISTER ADDRESSES
  localparam logic [15:0] A_ID = 16'h0000;
  localparam logic [15:0] A_VERSION = 16'h0004;
  localparam logic [15:0] A_CTRL = 16'h0008;
  localparam logic [15:0] A_STATUS = 16'h000C;
  localparam logic [15:0] A_CHAN_RESET = 16'h0010;
  localparam logic [15:0] A_TIME_INC = 16'h0014;
  localparam logic [15:0] A_TIME_LO = 16'h0018;
  localparam logic [15:0] A_TIME_HI = 16'h001C;
  localparam logic [15:0] A_IRQ_STATUS = 16'h0020;
  localparam logic [15:0] A_IRQ_ENABLE = 16'h0024;
  localparam logic [15:0] A_COUNTER_CLEAR = 16'h0028;

  // Register classes of the model
  typedef enum int {
    C_UNMAPPED,
    C_SETTING,
    C_CHAN_STALE_LO,
    C_CHAN_STALE_HI,
    C_HOLD_FREE,
    C_ID,
    C_VERSION,
    C_CTRL,
    C_STATUS,
    C_CHAN_RESET,
    C_TIME_INC,
    C_TIME_LO,
    C_TIME_HI,
    C_IRQ_STATUS,
    C_IRQ_ENABLE,
    C_COUNTER_CLEAR,
    C_CHAN_CFG,
    C_PROF,
    C_TBL_ADDR,
    C_TBL_PORT,
    C_LINE_CNT,
    C_BLOCK_CNT,
    C_FX_CNT,
    C_EXPECT_LO,
    C_EXPECT_HI,
    C_CHAN_STATE
  } reg_class_e;

  // Writable bits of the five profile registers
  localparam logic [31:0] PROF_MASK[5] = '{
      32'h0000_0FFF,
      32'h0001_0FFF,
      32'h0001_03FF,
      32'h0003_03FF,
      32'h0001_FFFF
  };
  localparam logic [31:0] PROF_RESET[5] = '{
      32'h0000_0A00,
      32'h0000_080A,
      32'h0000_0212,
      32'h0000_0214,
      32'h0001_FFFF
  };

  // Writable bits and reset values of the settings block, by word index
  function automatic logic [31:0] setting_mask(input int word);
    case (word)
      12, 17, 19: return 32'h0000_FFFF;  // SKEW_WINDOW, REQ_RATE, FEC_SETTLE
      13, 14, 16, 20, 24:
      return 32'h00FF_FFFF;  // FEC_WAIT, GAP_TIMEOUT, REQ_RETRY, BLOCK_TIMEOUT, HOLD_TIMEOUT
      15: return 32'h0000_000F;  // RETRY_LIMIT
      18: return 32'h0000_00FF;  // FEC_B
      21, 26, 28, 30: return 32'hFFFF_FFFF;  // STALE_TIMEOUT, MAC low words, REQ_SRC_ADDR
      27, 29, 31: return 32'h0000_FFFF;  // MAC high words, REQ_SRC_PORT
      default:
      if (word >= 32 && word < 48) return (word % 2 == 0) ? 32'hFFFF_FFFF : 32'h0000_FFFF;
      else return 32'h0;
    endcase
  endfunction

  function automatic logic [31:0] setting_reset(input int word);
    case (word)
      12: return 32'h0000_0100;
      13: return 32'h0000_4E20;
      14: return 32'h0003_0000;
      15: return 32'h0000_0003;
      16: return 32'h0000_4000;
      17: return 32'h0000_0040;
      19: return 32'h0000_0400;
      20: return 32'h0001_0000;
      24: return 32'h0003_0000;
      default: return 32'h0;
    endcase
  endfunction

  // CLOCK AND RESET
  logic   clk = 1'b0;
  logic   rst_n = 1'b1;
  longint cyc = 0;
  longint max_cycles = 2000000;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (cyc > max_cycles) begin
      fail($sformatf("watchdog at cycle %0d", cyc));
      finish_test();
    end
  end

  // DUT
  logic                               psel = 1'b0;
  logic                               penable = 1'b0;
  logic                               pwrite = 1'b0;
  logic [                       15:0] paddr = '0;
  logic [                       31:0] pwdata = '0;
  logic [                       31:0] prdata;
  logic                               pready;
  logic                               pslverr;
  logic                               irq;
  logic                               csr_enable;
  logic                               csr_clear;
  logic                               csr_quiesce;
  logic [      LINES*CHANNELS*32-1:0] csr_tbl_addr;
  logic [      LINES*CHANNELS*16-1:0] csr_tbl_port;
  logic [         LINES*CHANNELS-1:0] csr_tbl_valid;
  logic [             CHANNELS*3-1:0] csr_chan_prof;
  logic [               CHANNELS-1:0] csr_chan_fec;
  logic [HFH_PROFILES*HFH_PROF_W-1:0] csr_prof;
  logic [                       63:0] csr_time;
  logic                               csr_chan_rst_valid;
  logic [                        5:0] csr_chan_rst_channel;
  logic [                        5:0] csr_stat_channel;
  logic                               arb_chan_rst_busy;
  logic [                       63:0] arb_stat_expect;
  logic [                        7:0] arb_stat_state;
  logic [                RX_EV_W-1:0] rx_event = '0;
  logic [                AM_EV_W-1:0] am_event = '0;
  logic [                FX_EV_W-1:0] fx_event = '0;
  logic [                       13:0] hold_free_words = 14'h2000;
  logic [                  LINES-1:0] rx_hdr_valid = '0;
  logic [                LINES*6-1:0] rx_hdr_channel = '0;
  logic                               csr_rec_unsolicited;
  logic [                       15:0] csr_skew_window;
  logic [                       23:0] csr_fec_wait;
  logic [                       23:0] csr_gap_timeout;
  logic [                        3:0] csr_retry_limit;
  logic [                       23:0] csr_req_retry;
  logic [                       15:0] csr_req_rate;
  logic [                        7:0] csr_fec_b;
  logic [                       15:0] csr_fec_settle;
  logic [                       23:0] csr_block_timeout;
  logic [                       23:0] csr_hold_timeout;
  logic [                       47:0] csr_req_src_mac;
  logic [                       47:0] csr_req_dst_mac;
  logic [                       31:0] csr_req_src_addr;
  logic [                       15:0] csr_req_src_port;
  logic [                      255:0] csr_req_server_addr;
  logic [                      127:0] csr_req_server_port;
  logic                               msg_idle = 1'b1;
  logic                               req_idle = 1'b1;

  hfh_csr u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .psel                (psel),
      .penable             (penable),
      .pwrite              (pwrite),
      .paddr               (paddr),
      .pwdata              (pwdata),
      .prdata              (prdata),
      .pready              (pready),
      .pslverr             (pslverr),
      .irq                 (irq),
      .csr_enable          (csr_enable),
      .csr_clear           (csr_clear),
      .csr_quiesce         (csr_quiesce),
      .csr_tbl_addr        (csr_tbl_addr),
      .csr_tbl_port        (csr_tbl_port),
      .csr_tbl_valid       (csr_tbl_valid),
      .csr_chan_prof       (csr_chan_prof),
      .csr_chan_fec        (csr_chan_fec),
      .csr_prof            (csr_prof),
      .csr_time            (csr_time),
      .csr_chan_rst_valid  (csr_chan_rst_valid),
      .csr_chan_rst_channel(csr_chan_rst_channel),
      .csr_stat_channel    (csr_stat_channel),
      .csr_rec_unsolicited (csr_rec_unsolicited),
      .csr_skew_window     (csr_skew_window),
      .csr_fec_wait        (csr_fec_wait),
      .csr_gap_timeout     (csr_gap_timeout),
      .csr_retry_limit     (csr_retry_limit),
      .csr_req_retry       (csr_req_retry),
      .csr_req_rate        (csr_req_rate),
      .csr_fec_b           (csr_fec_b),
      .csr_fec_settle      (csr_fec_settle),
      .csr_block_timeout   (csr_block_timeout),
      .csr_hold_timeout    (csr_hold_timeout),
      .csr_req_src_mac     (csr_req_src_mac),
      .csr_req_dst_mac     (csr_req_dst_mac),
      .csr_req_src_addr    (csr_req_src_addr),
      .csr_req_src_port    (csr_req_src_port),
      .csr_req_server_addr (csr_req_server_addr),
      .csr_req_server_port (csr_req_server_port),
      .arb_chan_rst_busy   (arb_chan_rst_busy),
      .arb_stat_expect     (arb_stat_expect),
      .arb_stat_state      (arb_stat_state),
      .rx_event            (rx_event),
      .am_event            (am_event),
      .fx_event            (fx_event),
      .hold_free_words     (hold_free_words),
      .rx_hdr_valid        (rx_hdr_valid),
      .rx_hdr_channel      (rx_hdr_channel),
      .msg_idle            (msg_idle),
      .req_idle            (req_idle)
  );

  // Trace of the channel reset handshake, with +trace
  always @(posedge clk)
    if ($test$plusargs("trace"))
      $display("[%0d] psel %b pen %b wr %b addr %h wdata %h rdy %b err %b rdata %h pulse %b busy %b release %b",
               cyc, psel, penable, pwrite, paddr, pwdata, pready, pslverr, prdata, csr_chan_rst_valid,
               arb_chan_rst_busy, stub_release);

  // STUB ARBITER
  // Busy rises in the cycle after the start pulse and falls when the test
  // releases it or the datapath clear ends it.
  logic [63:0] stub_expect         [CHANNELS];
  logic [ 7:0] stub_state          [CHANNELS];
  logic        stub_release = 1'b0;
  int          chan_rst_pulses = 0;
  logic [ 5:0] last_rst_channel;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_chan_rst_busy <= 1'b0;
    end else if (csr_clear) begin
      arb_chan_rst_busy <= 1'b0;
    end else if (csr_chan_rst_valid) begin
      arb_chan_rst_busy <= 1'b1;
    end else if (stub_release) begin
      arb_chan_rst_busy <= 1'b0;
    end
  end

  always @(posedge clk) begin
    arb_stat_expect <= stub_expect[csr_stat_channel];
    arb_stat_state  <= stub_state[csr_stat_channel];
    if (rst_n && csr_chan_rst_valid) begin
      chan_rst_pulses  <= chan_rst_pulses + 1;
      last_rst_channel <= csr_chan_rst_channel;
    end
  end

  initial begin
    for (int ch = 0; ch < CHANNELS; ch++) begin
      stub_expect[ch] = {32'hC0DE_0000 | 32'(ch), 32'h1234_5600 ^ (32'(ch) * 32'h0101_0101)};
      stub_state[ch]  = 8'(ch * 37 + 5);
    end
  end

  // RESULT
  int    errors = 0;
  string first_error = "";
  string res_file = "";
  string test_name = "";

  function automatic void fail(string msg);
    if (errors == 0) first_error = msg;
    errors++;
    $display("[%0d] ERROR %s", cyc, msg);
  endfunction

  task automatic finish_test();
    int fd;
    if (res_file != "") begin
      fd = $fopen(res_file, "w");
      if (errors == 0) $fdisplay(fd, "PASS");
      else $fdisplay(fd, "FAIL %s (%0d errors)", first_error, errors);
      $fclose(fd);
    end
    $display("%s: %s after %0d cycles, %0d errors", test_name, errors == 0 ? "PASS" : "FAIL", cyc,
             errors);
    $finish;
  endtask

  // CHAN_STALE and the STALE interrupt are checked by csr_stale itself while this is set.
  logic stale_loose = 1'b0;

  // REGISTER MODEL
  logic m_enable;
  logic m_rec_unsolicited;
  logic [31:0] m_setting[SETTING_WORDS];
  logic [31:0] m_fx_count[FX_COUNTERS];
  logic m_dp_busy;
  logic m_chan_busy;
  logic m_setup_seen;  // a setup phase was seen for the transfer in progress
  logic m_setup_err;
  logic m_chan_seen;
  logic [5:0] m_chan_channel;
  logic [31:0] m_time_inc;
  logic [63:0] m_time;
  logic [31:0] m_time_lo_load;
  logic [31:0] m_time_hi_latch;
  logic [8:0] m_irq_status;
  logic [8:0] m_irq_enable;
  logic m_irq_now;
  logic m_irq_prev;
  logic [2:0] m_chan_prof[CHANNELS];
  logic m_chan_fec[CHANNELS];
  logic [31:0] m_prof[HFH_PROFILES][5];
  logic [31:0] m_tbl_addr[LINES][CHANNELS];
  logic [31:0] m_tbl_port[LINES][CHANNELS];
  logic [31:0] m_line_count[LINES][LINE_COUNTERS];
  logic [31:0] m_block_count[BLOCK_COUNTERS];
  int m_clear_run;
  logic [63:0] m_time_setup;

  function automatic void model_reset();
    m_enable          = 1'b0;
    m_rec_unsolicited = 1'b0;
    for (int w = 0; w < SETTING_WORDS; w++) m_setting[w] = setting_reset(w);
    for (int i = 0; i < FX_COUNTERS; i++) m_fx_count[i] = '0;
    m_dp_busy       = 1'b0;
    m_chan_busy     = 1'b0;
    m_setup_seen    = 1'b0;
    m_setup_err     = 1'b0;
    m_chan_seen     = 1'b0;
    m_chan_channel  = '0;
    m_time_inc      = 32'h0002_C71C;
    m_time          = '0;
    m_time_lo_load  = '0;
    m_time_hi_latch = '0;
    m_irq_status    = '0;
    m_irq_enable    = '0;
    m_irq_now       = 1'b0;
    m_irq_prev      = 1'b0;
    m_clear_run     = 0;
    for (int ch = 0; ch < CHANNELS; ch++) begin
      m_chan_prof[ch] = '0;
      m_chan_fec[ch]  = 1'b0;
    end
    for (int p = 0; p < HFH_PROFILES; p++) for (int f = 0; f < 5; f++) m_prof[p][f] = PROF_RESET[f];
    for (int l = 0; l < LINES; l++)
    for (int e = 0; e < CHANNELS; e++) begin
      m_tbl_addr[l][e] = '0;
      m_tbl_port[l][e] = '0;
    end
    for (int l = 0; l < LINES; l++) for (int i = 0; i < LINE_COUNTERS; i++) m_line_count[l][i] = '0;
    for (int i = 0; i < BLOCK_COUNTERS; i++) m_block_count[i] = '0;
  endfunction

  // Address map as given by the register map table
  function automatic reg_class_e classify(input logic [15:0] address, output int index,
                                          output int sub);
    int a;
    a     = int'({address[15:2], 2'b00});
    index = 0;
    sub   = 0;
    if (a < 'h30) begin
      case (a)
        'h00: return C_ID;
        'h04: return C_VERSION;
        'h08: return C_CTRL;
        'h0C: return C_STATUS;
        'h10: return C_CHAN_RESET;
        'h14: return C_TIME_INC;
        'h18: return C_TIME_LO;
        'h1C: return C_TIME_HI;
        'h20: return C_IRQ_STATUS;
        'h24: return C_IRQ_ENABLE;
        'h28: return C_COUNTER_CLEAR;
        default: return C_UNMAPPED;
      endcase
    end
    if (a <= 'hBC) begin
      index = a / 4;
      case (a)
        'h58: return C_CHAN_STALE_LO;
        'h5C: return C_CHAN_STALE_HI;
        'h64: return C_HOLD_FREE;
        default: return C_SETTING;
      endcase
    end
    if (a >= 'h100 && a < 'h100 + 4 * CHANNELS) begin
      index = (a - 'h100) / 4;
      return C_CHAN_CFG;
    end
    if (a >= 'h400 && a < 'h400 + 'h20 * HFH_PROFILES) begin
      index = (a - 'h400) / 'h20;
      sub   = ((a - 'h400) % 'h20) / 4;
      return (sub < 5) ? C_PROF : C_UNMAPPED;
    end
    if (a >= 'h1000 && a < 'h2000) begin
      index = (a - 'h1000) / 'h400;
      sub   = ((a - 'h1000) % 'h400) / 8;
      if (sub >= CHANNELS) return C_UNMAPPED;
      return (a % 8 == 0) ? C_TBL_ADDR : C_TBL_PORT;
    end
    if (a >= 'h2000 && a < 'h2100) begin
      index = (a - 'h2000) / 'h40;
      sub   = ((a - 'h2000) % 'h40) / 4;
      return (sub < LINE_COUNTERS) ? C_LINE_CNT : C_UNMAPPED;
    end
    if (a >= 'h2100 && a < 'h2100 + 4 * BLOCK_COUNTERS) begin
      sub = (a - 'h2100) / 4;
      return C_BLOCK_CNT;
    end
    if (a >= 'h2180 && a < 'h2180 + 4 * FX_COUNTERS) begin
      sub = (a - 'h2180) / 4;
      return C_FX_CNT;
    end
    if (a >= 'h3000 && a < 'h3000 + 'h10 * CHANNELS) begin
      index = (a - 'h3000) / 'h10;
      case ((a - 'h3000) % 'h10)
        0: return C_EXPECT_LO;
        4: return C_EXPECT_HI;
        8: return C_CHAN_STATE;
        default: return C_UNMAPPED;
      endcase
    end
    return C_UNMAPPED;
  endfunction

  function automatic logic model_error(input logic [15:0] address, input logic write);
    int index, sub;
    reg_class_e cls = classify(address, index, sub);
    if (cls == C_UNMAPPED) return 1'b1;
    // The busy flag is decoded at the setup phase, with the arbiter's flag of that cycle.
    if (write && cls == C_CHAN_RESET && m_chan_busy && !(m_chan_seen && !arb_chan_rst_busy))
      return 1'b1;
    return 1'b0;
  endfunction

  function automatic logic [31:0] model_read(input logic [15:0] address);
    int index, sub;
    reg_class_e cls = classify(address, index, sub);
    case (cls)
      C_ID:            return 32'h4846_4831;
      C_VERSION:       return 32'h0001_0000;
      C_CTRL:          return {29'd0, m_rec_unsolicited, m_dp_busy, m_enable};
      C_SETTING:       return m_setting[index];
      C_CHAN_STALE_LO: return 32'd0;
      C_CHAN_STALE_HI: return 32'd0;
      C_HOLD_FREE:     return {18'd0, hold_free_words};
      C_FX_CNT:        return m_fx_count[sub];
      C_STATUS:        return {30'd0, m_chan_busy, m_dp_busy};
      C_CHAN_RESET:    return {m_chan_busy, 25'd0, m_chan_channel};
      C_TIME_INC:      return m_time_inc;
      C_TIME_LO:       return m_time[31:0];
      C_TIME_HI:       return m_time_hi_latch;
      C_IRQ_STATUS:    return {23'd0, m_irq_status};
      C_IRQ_ENABLE:    return {23'd0, m_irq_enable};
      C_CHAN_CFG:      return {23'd0, m_chan_fec[index], 5'd0, m_chan_prof[index]};
      C_PROF:          return m_prof[index][sub];
      C_TBL_ADDR:      return m_tbl_addr[index][sub];
      C_TBL_PORT:      return m_tbl_port[index][sub];
      C_LINE_CNT:      return m_line_count[index][sub];
      C_BLOCK_CNT:     return m_block_count[sub];
      C_EXPECT_LO:     return stub_expect[index][31:0];
      C_EXPECT_HI:     return stub_expect[index][63:32];
      C_CHAN_STATE:    return {26'd0, stub_state[index][5:0]};
      default:         return 32'd0;
    endcase
  endfunction

  // Writes other than the time, counter and interrupt side effects
  function automatic void model_write(input logic [15:0] address, input logic [31:0] data);
    int index, sub;
    reg_class_e cls = classify(address, index, sub);
    case (cls)
      C_CTRL: begin
        m_enable = data[0];
        m_rec_unsolicited = data[2];
        if (data[1]) m_dp_busy = 1'b1;
      end
      C_CHAN_RESET: begin
        m_chan_channel = data[5:0];
        if (data[31]) begin
          m_chan_busy = 1'b1;
          m_chan_seen = 1'b0;
        end
      end
      C_TIME_INC:   m_time_inc = data;
      C_TIME_LO:    m_time_lo_load = data;
      C_IRQ_ENABLE: m_irq_enable = data[8:0];
      C_CHAN_CFG: begin
        m_chan_prof[index] = data[2:0];
        m_chan_fec[index]  = data[8];
      end
      C_PROF:       m_prof[index][sub] = data & PROF_MASK[sub];
      C_TBL_ADDR:   m_tbl_addr[index][sub] = data;
      C_TBL_PORT:   m_tbl_port[index][sub] = data & 32'h8000_FFFF;
      C_SETTING:    m_setting[index] = data & setting_mask(index);
      default:      ;
    endcase
  endfunction

  // Interrupt causes from one cycle of events
  localparam int PARSE_EVENTS[8] = '{
      HFH_RX_EV_NOT_UDP,
      HFH_RX_EV_IP_CSUM,
      HFH_RX_EV_FRAGMENT,
      HFH_RX_EV_MALFORMED,
      HFH_RX_EV_FEC_HDR,
      HFH_RX_EV_FEC_MISMATCH,
      HFH_RX_EV_TRUNCATED,
      HFH_RX_EV_OVERSIZE
  };

  function automatic logic [8:0] event_irq(
      input logic [RX_EV_W-1:0] rx, input logic [AM_EV_W-1:0] am, input logic [FX_EV_W-1:0] fx);
    logic [8:0] set = '0;
    for (int l = 0; l < LINES; l++)
    for (int k = 0; k < 8; k++) if (rx[l*HFH_RX_EV_N+PARSE_EVENTS[k]]) set[4] = 1'b1;
    set[2] = |am[HFH_AM_EV_HOLD_DROP*3+:3];
    set[3] = |am[HFH_AM_EV_MSG_OVERFLOW*3+:3];
    set[5] = |am[HFH_AM_EV_CANCEL*3+:3];
    set[7] = |fx[HFH_FX_EV_DECODE_FAIL*3+:3];
    set[8] = |fx[HFH_FX_EV_SLOT_SHORTAGE*3+:3];
    return set;
  endfunction

  // One clock edge of the model
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_reset();
    end else begin
      automatic logic done = psel && penable && pready;
      // a write is refused by the state at its setup phase
      automatic logic wr = done && pwrite && !(m_setup_seen ? m_setup_err : model_error(paddr, 1'b1));
      automatic int index, sub;
      automatic reg_class_e cls = classify(paddr, index, sub);
      automatic logic [8:0] set = event_irq(rx_event, am_event, fx_event);

      if (psel && !penable) begin
        m_setup_seen = 1'b1;
        m_setup_err  = model_error(paddr, pwrite);
      end else if (done) begin
        m_setup_seen = 1'b0;
      end

      // Read snapshot of the time counter at setup and access
      if (psel && !penable && !pwrite && cls == C_TIME_LO) m_time_setup = m_time;

      // Interrupt output, one cycle behind status
      m_irq_prev = m_irq_now;
      m_irq_now  = |(m_irq_status & m_irq_enable);

      // Datapath reset end
      if (csr_clear) begin
        m_clear_run++;
        if (m_clear_run == 16) begin
          m_dp_busy = 1'b0;
          set[0]    = 1'b1;
        end
      end else begin
        m_clear_run = 0;
      end

      // Channel reset end
      if (m_chan_busy) begin
        if (arb_chan_rst_busy) m_chan_seen = 1'b1;
        else if (m_chan_seen) begin
          m_chan_busy = 1'b0;
          set[1]      = 1'b1;
        end
      end

      // Time counter
      if (wr && cls == C_TIME_HI) m_time = {pwdata, m_time_lo_load};
      else m_time = m_time + {32'd0, m_time_inc};

      // Counters
      if (wr && cls == C_COUNTER_CLEAR) begin
        for (int l = 0; l < LINES; l++)
        for (int i = 0; i < LINE_COUNTERS; i++) m_line_count[l][i] = '0;
        for (int i = 0; i < BLOCK_COUNTERS; i++) m_block_count[i] = '0;
        for (int i = 0; i < FX_COUNTERS; i++) m_fx_count[i] = '0;
      end else begin
        for (int i = 0; i < FX_COUNTERS; i++) m_fx_count[i] += 32'(fx_event[i*3+:3]);
        for (int l = 0; l < LINES; l++)
        for (int i = 0; i < LINE_COUNTERS; i++)
        m_line_count[l][i] += 32'(rx_event[l*HFH_RX_EV_N+i]);
        for (int i = 0; i < BLOCK_COUNTERS; i++) m_block_count[i] += 32'(am_event[i*3+:3]);
      end

      // Interrupt status
      if (wr && cls == C_IRQ_STATUS) m_irq_status = (m_irq_status & ~pwdata[8:0]) | set;
      else m_irq_status = m_irq_status | set;

      if (wr) model_write(paddr, pwdata);
    end
  end

  // CONTINUOUS CHECKS
  always @(negedge clk) begin
    if (rst_n) begin
      if (csr_time !== m_time) fail($sformatf("csr_time %h, model %h", csr_time, m_time));
      if (!stale_loose && irq !== m_irq_now && irq !== m_irq_prev)
        fail($sformatf("irq %b, model %b", irq, m_irq_now));
      if (csr_enable !== m_enable) fail("csr_enable differs from CTRL.ENABLE");
      if (csr_rec_unsolicited !== m_rec_unsolicited)
        fail("csr_rec_unsolicited differs from CTRL.REC_UNSOLICITED");
    end else if (pready !== 1'b0) begin
      fail("PREADY high in reset");
    end
  end

  // Datapath outputs against the model
  int check_issued = 0;
  int check_done = 0;

  task automatic check_outputs();
    check_issued++;
    wait (check_done == check_issued);
  endtask

  initial begin : output_checker
    logic [HFH_PROF_W-1:0] p;
    forever begin
      wait (check_issued != check_done);
      for (int l = 0; l < LINES; l++) begin
        for (int e = 0; e < CHANNELS; e++) begin
          automatic int slot = l * CHANNELS + e;
          if (csr_tbl_addr[slot*32+:32] !== m_tbl_addr[l][e])
            fail($sformatf("csr_tbl_addr line %0d entry %0d", l, e));
          if (csr_tbl_port[slot*16+:16] !== m_tbl_port[l][e][15:0])
            fail($sformatf("csr_tbl_port line %0d entry %0d", l, e));
          if (csr_tbl_valid[slot] !== m_tbl_port[l][e][31])
            fail($sformatf("csr_tbl_valid line %0d entry %0d", l, e));
        end
      end
      for (int ch = 0; ch < CHANNELS; ch++) begin
        if (csr_chan_prof[ch*3+:3] !== m_chan_prof[ch]) fail($sformatf("csr_chan_prof %0d", ch));
        if (csr_chan_fec[ch] !== m_chan_fec[ch]) fail($sformatf("csr_chan_fec %0d", ch));
      end
      for (int i = 0; i < HFH_PROFILES; i++) begin
        p = csr_prof[i*HFH_PROF_W+:HFH_PROF_W];
        if (p[HFH_PF_SESS_OFF+:8] !== m_prof[i][0][7:0] || p[HFH_PF_SESS_W+:4] !== m_prof[i][0][11:8] ||
          p[HFH_PF_SEQ_OFF+:8] !== m_prof[i][1][7:0] || p[HFH_PF_SEQ_W+:4] !== m_prof[i][1][11:8] ||
          p[HFH_PF_SEQ_LE] !== m_prof[i][1][16] ||
          p[HFH_PF_CNT_OFF+:8] !== m_prof[i][2][7:0] || p[HFH_PF_CNT_W+:2] !== m_prof[i][2][9:8] ||
          p[HFH_PF_CNT_LE] !== m_prof[i][2][16] ||
          p[HFH_PF_MSG_OFF+:8] !== m_prof[i][3][7:0] || p[HFH_PF_LEN_W+:2] !== m_prof[i][3][9:8] ||
          p[HFH_PF_LEN_LE] !== m_prof[i][3][16] || p[HFH_PF_LEN_INCL] !== m_prof[i][3][17] ||
          p[HFH_PF_EOS_VAL+:16] !== m_prof[i][4][15:0] || p[HFH_PF_EOS_EN] !== m_prof[i][4][16])
          fail($sformatf("csr_prof %0d packing %h", i, p));
      end
      if (csr_skew_window !== m_setting[12][15:0]) fail("csr_skew_window");
      if (csr_fec_wait !== m_setting[13][23:0]) fail("csr_fec_wait");
      if (csr_gap_timeout !== m_setting[14][23:0]) fail("csr_gap_timeout");
      if (csr_retry_limit !== m_setting[15][3:0]) fail("csr_retry_limit");
      if (csr_req_retry !== m_setting[16][23:0]) fail("csr_req_retry");
      if (csr_req_rate !== m_setting[17][15:0]) fail("csr_req_rate");
      if (csr_fec_b !== m_setting[18][7:0]) fail("csr_fec_b");
      if (csr_fec_settle !== m_setting[19][15:0]) fail("csr_fec_settle");
      if (csr_block_timeout !== m_setting[20][23:0]) fail("csr_block_timeout");
      if (csr_hold_timeout !== m_setting[24][23:0]) fail("csr_hold_timeout");
      if (csr_req_src_mac !== {m_setting[27][15:0], m_setting[26]}) fail("csr_req_src_mac");
      if (csr_req_dst_mac !== {m_setting[29][15:0], m_setting[28]}) fail("csr_req_dst_mac");
      if (csr_req_src_addr !== m_setting[30]) fail("csr_req_src_addr");
      if (csr_req_src_port !== m_setting[31][15:0]) fail("csr_req_src_port");
      for (int p = 0; p < HFH_PROFILES; p++) begin
        if (csr_req_server_addr[p*32+:32] !== m_setting[32+2*p])
          fail($sformatf("csr_req_server_addr %0d", p));
        if (csr_req_server_port[p*16+:16] !== m_setting[33+2*p][15:0])
          fail($sformatf("csr_req_server_port %0d", p));
      end
      check_done++;
    end
  end

  // APB MASTER
  // One process runs every transfer and compares it with the model. Tests queue
  // transfers and wait, and a transfer queued at a falling edge starts there, so
  // transfers run back to back.
  typedef struct {
    logic        write;
    logic [15:0] address;
    logic [31:0] data;
  } apb_req_t;

  apb_req_t               apb_queue                                                   [$];
  int                     apb_issued = 0;
  int                     apb_done = 0;
  longint                 apb_setup_cycle = 0;  // cycle count at the last setup phase
  logic     [RX_EV_W-1:0] access_rx_event = '0;  // events driven in the access phase
  logic     [AM_EV_W-1:0] access_am_event = '0;
  logic     [FX_EV_W-1:0] access_fx_event = '0;
  logic     [       31:0] last_rdata;  // data of the last completed read

  function automatic int expected_waits(input logic [15:0] address, input logic write);
    int index, sub;
    reg_class_e cls = classify(address, index, sub);
    if (write) return 0;
    return (cls == C_EXPECT_LO || cls == C_EXPECT_HI || cls == C_CHAN_STATE) ? 1 : 0;
  endfunction

  initial begin : apb_master
    apb_req_t        req;
    logic     [31:0] rdata;
    logic     [31:0] expect_data;
    logic            err;
    logic            exp_err;
    logic            drive_events;
    int              waits;
    forever begin
      wait (apb_issued != apb_done);
      req = apb_queue.pop_front();
      drive_events = (access_rx_event != '0) || (access_am_event != '0) || (access_fx_event != '0);
      exp_err = model_error(req.address, req.write);

      // Setup
      apb_setup_cycle = cyc;
      psel = 1'b1;
      penable = 1'b0;
      pwrite = req.write;
      paddr = req.address;
      pwdata = req.write ? req.data : $urandom;
      @(negedge clk);

      // Access
      penable = 1'b1;
      if (drive_events) begin
        rx_event = access_rx_event;
        am_event = access_am_event;
        fx_event = access_fx_event;
      end
      waits = 0;
      while (!pready && waits <= 16) begin
        @(negedge clk);
        if (drive_events) begin
          rx_event = '0;
          am_event = '0;
          fx_event = '0;
        end
        waits++;
      end
      rdata = prdata;
      err   = pslverr;
      if (!pready) fail($sformatf("no PREADY for address %h", req.address));
      expect_data = exp_err ? 32'd0 : model_read(req.address);
      @(negedge clk);
      if (drive_events) begin
        rx_event = '0;
        am_event = '0;
        fx_event = '0;
      end
      psel    = 1'b0;
      penable = 1'b0;
      pwrite  = 1'b0;

      // Response
      if (err !== exp_err)
        fail($sformatf(
             "%s %h: PSLVERR %b, expected %b",
             req.write ? "write" : "read",
             req.address,
             err,
             exp_err
             ));
      if (waits != expected_waits(req.address, req.write))
        fail($sformatf("%s %h: %0d wait states", req.write ? "write" : "read", req.address, waits));
      if (!req.write && req.address[15:2] == A_TIME_LO[15:2]) begin
        if (rdata !== m_time_setup[31:0] && rdata !== m_time_setup[31:0] + m_time_inc)
          fail($sformatf("TIME_LO %h, model window from %h", rdata, m_time_setup[31:0]));
        m_time_hi_latch = (rdata === m_time_setup[31:0]) ? m_time_setup[63:32] :
            32'((m_time_setup + {32'd0, m_time_inc}) >> 32);
      end else if (!req.write && stale_loose && !exp_err &&
                   (req.address[15:2] == 14'h0016 || req.address[15:2] == 14'h0017)) begin
        // CHAN_STALE is checked by the stale test
      end else if (!req.write && stale_loose && req.address[15:2] == A_IRQ_STATUS[15:2]) begin
        if ((rdata & ~32'h40) !== (expect_data & ~32'h40))
          fail($sformatf("read %h: %h, expected %h", req.address, rdata, expect_data));
        m_irq_status[6] = rdata[6];
      end else if (!req.write && rdata !== expect_data) begin
        fail($sformatf("read %h: %h, expected %h", req.address, rdata, expect_data));
      end
      last_rdata = rdata;
      apb_done++;
    end
  end

  task automatic apb_queue_op(input logic write, input logic [15:0] address,
                              input logic [31:0] data);
    apb_req_t req;
    req.write   = write;
    req.address = address;
    req.data    = data;
    apb_queue.push_back(req);
    apb_issued++;
  endtask

  task automatic write_reg(input logic [15:0] address, input logic [31:0] data);
    apb_queue_op(1'b1, address, data);
    wait (apb_done == apb_issued);
  endtask

  task automatic read_check(input logic [15:0] address);
    apb_queue_op(1'b0, address, 32'd0);
    wait (apb_done == apb_issued);
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic hw_reset(input int cycles);
    #2 rst_n = 1'b0;
    psel    = 1'b0;
    penable = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Every mapped register and a sample of the unmapped space
  task automatic sweep_map();
    for (int a = 0; a < 'h4000; a += 4) read_check(16'(a));
    read_check(16'h4000);
    read_check(16'h7FFC);
    read_check(16'h8000);
    read_check(16'hC010);
    read_check(16'hFFFC);
  endtask

  task automatic read_counters();
    for (int l = 0; l < LINES; l++)
      for (int i = 0; i < 16; i++) read_check(16'(16'h2000 + 'h40 * l + 4 * i));
    for (int i = 0; i < 16; i++) read_check(16'(16'h2100 + 4 * i));
    for (int i = 0; i < 16; i++) read_check(16'(16'h2180 + 4 * i));
  endtask

  // Random events for a number of cycles, then quiet
  task automatic random_events(input int cycles, input int percent);
    for (int c = 0; c < cycles; c++) begin
      for (int b = 0; b < RX_EV_W; b++) rx_event[b] = ($urandom_range(99) < percent);
      for (int b = 0; b < HFH_AM_EV_N; b++)
      am_event[b*3+:3] = ($urandom_range(99) < percent) ? 3'($urandom_range(7)) : 3'd0;
      for (int b = 0; b < HFH_FX_EV_N; b++)
      fx_event[b*3+:3] = ($urandom_range(99) < percent) ? 3'($urandom_range(7)) : 3'd0;
      @(negedge clk);
    end
    rx_event = '0;
    am_event = '0;
    fx_event = '0;
    idle(3);
  endtask

  // Random data for a register, leaving reset and channel reset starts alone
  function automatic logic [31:0] random_data(input logic [15:0] address);
    logic [31:0] data = $urandom;
    if (address[15:2] == A_CTRL[15:2]) data[1] = 1'b0;
    if (address[15:2] == A_CHAN_RESET[15:2]) data[31] = 1'b0;
    return data;
  endfunction

  // TESTS
  task automatic test_regs();
    sweep_map();
    read_check(16'h0003);
    read_check(16'h0005);
    read_check(16'h0402);
    read_check(16'h3009);
    check_outputs();
  endtask

  task automatic test_access();
    // RW registers, all ones then random
    logic [15:0] rw[$];
    rw.push_back(A_CTRL);
    rw.push_back(A_CHAN_RESET);
    rw.push_back(A_TIME_INC);
    rw.push_back(A_IRQ_ENABLE);
    for (int a = 'h30; a <= 'hBC; a += 4)
      if (a != 'h58 && a != 'h5C && a != 'h64) rw.push_back(16'(a));
    for (int ch = 0; ch < CHANNELS; ch++) rw.push_back(16'(16'h0100 + 4 * ch));
    for (int p = 0; p < HFH_PROFILES; p++)
      for (int f = 0; f < 5; f++) rw.push_back(16'(16'h0400 + 'h20 * p + 4 * f));
    for (int l = 0; l < LINES; l++)
      for (int e = 0; e < CHANNELS; e++) begin
        rw.push_back(16'(16'h1000 + 'h400 * l + 8 * e));
        rw.push_back(16'(16'h1004 + 'h400 * l + 8 * e));
      end
    foreach (rw[i]) begin
      write_reg(rw[i], random_data(rw[i]) | 32'h7FFF_FFFD);
      read_check(rw[i]);
    end
    check_outputs();
    foreach (rw[i]) write_reg(rw[i], random_data(rw[i]));
    foreach (rw[i]) read_check(rw[i]);
    check_outputs();
    foreach (rw[i]) write_reg(rw[i], 32'd0);
    check_outputs();

    // Read-only, later and unmapped writes
    write_reg(A_ID, 32'hFFFF_FFFF);
    write_reg(A_VERSION, 32'hFFFF_FFFF);
    write_reg(A_STATUS, 32'hFFFF_FFFF);
    write_reg(A_COUNTER_CLEAR, 32'h0);
    write_reg(16'h0058, 32'hFFFF_FFFF);
    write_reg(16'h005C, 32'hFFFF_FFFF);
    write_reg(16'h0064, 32'hFFFF_FFFF);
    write_reg(16'h00C0, 32'hFFFF_FFFF);
    write_reg(16'h00FC, 32'hFFFF_FFFF);
    write_reg(16'h21B4, 32'hFFFF_FFFF);
    write_reg(16'h21B8, 32'hFFFF_FFFF);
    write_reg(16'h21C0, 32'hFFFF_FFFF);
    write_reg(16'h2000, 32'hFFFF_FFFF);
    write_reg(16'h2130, 32'hFFFF_FFFF);
    write_reg(16'h3000, 32'hFFFF_FFFF);
    write_reg(16'h3008, 32'hFFFF_FFFF);
    write_reg(16'h002C, 32'hFFFF_FFFF);
    write_reg(16'h0080, 32'hFFFF_FFFF);
    write_reg(16'h0200, 32'hFFFF_FFFF);
    write_reg(16'h0414, 32'hFFFF_FFFF);
    write_reg(16'h04FC, 32'hFFFF_FFFF);
    write_reg(16'h1200, 32'hFFFF_FFFF);
    write_reg(16'h13FC, 32'hFFFF_FFFF);
    write_reg(16'h1E04, 32'hFFFF_FFFF);
    write_reg(16'h2038, 32'hFFFF_FFFF);
    write_reg(16'h2134, 32'hFFFF_FFFF);
    write_reg(16'h300C, 32'hFFFF_FFFF);
    write_reg(16'h3400, 32'hFFFF_FFFF);
    write_reg(16'h4000, 32'hFFFF_FFFF);
    write_reg(16'hF104, 32'hFFFF_FFFF);
    sweep_map();
    check_outputs();
  endtask

  task automatic test_time();
    read_check(A_TIME_LO);
    read_check(A_TIME_HI);

    // Increment and load
    write_reg(A_TIME_INC, 32'd1);
    idle(20);
    write_reg(A_TIME_LO, 32'hFFFF_FF00);
    idle(5);
    write_reg(A_TIME_HI, 32'h0000_0007);
    write_reg(A_TIME_INC, 32'h0000_0010);
    read_check(A_TIME_LO);
    idle(40);
    read_check(A_TIME_HI);
    read_check(A_TIME_LO);
    read_check(A_TIME_HI);

    // Load again without a new low word, then a stopped and a large increment
    write_reg(A_TIME_HI, 32'hFFFF_FFFF);
    write_reg(A_TIME_INC, 32'd0);
    idle(10);
    read_check(A_TIME_LO);
    read_check(A_TIME_HI);
    write_reg(A_TIME_INC, 32'hFFFF_FFFF);
    idle(300);
    read_check(A_TIME_LO);
    read_check(A_TIME_HI);
    read_check(A_TIME_INC);
  endtask

  task automatic test_counters();
    random_events(2000, 30);
    read_counters();

    // Clear with an event on every counter in the same cycle
    random_events(200, 50);
    access_rx_event = '1;
    for (int i = 0; i < HFH_AM_EV_N; i++) access_am_event[i*3+:3] = 3'd7;
    for (int i = 0; i < HFH_FX_EV_N; i++) access_fx_event[i*3+:3] = 3'd7;
    write_reg(A_COUNTER_CLEAR, 32'h0);
    access_rx_event = '0;
    access_am_event = '0;
    access_fx_event = '0;
    read_counters();

    // Clear then one event in the next cycle
    random_events(50, 50);
    fork
      write_reg(A_COUNTER_CLEAR, 32'h0);
      begin
        @(negedge clk);
        @(negedge clk);
        rx_event = '1;
        for (int i = 0; i < HFH_AM_EV_N; i++) am_event[i*3+:3] = 3'd5;
        for (int i = 0; i < HFH_FX_EV_N; i++) fx_event[i*3+:3] = 3'd6;
      end
    join
    rx_event = '0;
    am_event = '0;
    fx_event = '0;
    idle(3);
    read_counters();

    // Read right after the clear write
    random_events(20, 50);
    write_reg(A_COUNTER_CLEAR, 32'h0);
    read_check(16'h2000);
    read_check(16'h2100);
    read_check(16'h2130);
    read_check(16'h2180);
    read_check(16'h21B4);

    // Wrap, from counters loaded through the hierarchy
    for (int l = 0; l < LINES; l++)
      for (int i = 0; i < LINE_COUNTERS; i++) m_line_count[l][i] = 32'hFFFF_FFF8;
    for (int i = 0; i < BLOCK_COUNTERS; i++) m_block_count[i] = 32'hFFFF_FFE0;
    for (int i = 0; i < FX_COUNTERS; i++) m_fx_count[i] = 32'hFFFF_FFD0;
    u_dut.u_counters.line_count_q  = {LINES * LINE_COUNTERS{32'hFFFF_FFF8}};
    u_dut.u_counters.block_count_q = {BLOCK_COUNTERS{32'hFFFF_FFE0}};
    u_dut.u_counters.fx_count_q    = {FX_COUNTERS{32'hFFFF_FFD0}};
    random_events(40, 60);
    read_counters();
  endtask

  task automatic test_irq();
    int bit_index;
    write_reg(A_IRQ_ENABLE, 32'h1FF);
    read_check(A_IRQ_STATUS);

    // Receiver events one at a time on every line
    for (int l = 0; l < LINES; l++) begin
      for (int e = 0; e < HFH_RX_EV_N; e++) begin
        rx_event[l*HFH_RX_EV_N+e] = 1'b1;
        @(negedge clk);
        rx_event = '0;
        idle(3);
        read_check(A_IRQ_STATUS);
        write_reg(A_IRQ_STATUS, 32'h1FF);
        idle(3);
        read_check(A_IRQ_STATUS);
      end
    end

    // Arbitration and output events
    for (int e = 0; e < HFH_AM_EV_N; e++) begin
      am_event[e*3+:3] = 3'($urandom_range(1, 7));
      @(negedge clk);
      am_event = '0;
      idle(3);
      read_check(A_IRQ_STATUS);
      write_reg(A_IRQ_STATUS, 32'h1FF);
      read_check(A_IRQ_STATUS);
    end

    // FEC, hold, gap and request events
    for (int e = 0; e < HFH_FX_EV_N; e++) begin
      fx_event[e*3+:3] = 3'($urandom_range(1, 7));
      @(negedge clk);
      fx_event = '0;
      idle(3);
      read_check(A_IRQ_STATUS);
      write_reg(A_IRQ_STATUS, 32'h1FF);
      read_check(A_IRQ_STATUS);
    end

    // Set wins over a clear in the same cycle
    am_event[HFH_AM_EV_CANCEL*3+:3] = 3'd1;
    @(negedge clk);
    am_event = '0;
    access_am_event[HFH_AM_EV_CANCEL*3+:3] = 3'd2;
    write_reg(A_IRQ_STATUS, 32'h020);
    access_am_event = '0;
    idle(2);
    read_check(A_IRQ_STATUS);
    if (irq !== 1'b1) fail("irq low with CANCEL pending");

    // Enable mask and clear of other bits only
    write_reg(A_IRQ_ENABLE, 32'h000);
    idle(3);
    if (irq !== 1'b0) fail("irq high with every enable off");
    write_reg(A_IRQ_STATUS, 32'h1DF);
    read_check(A_IRQ_STATUS);
    write_reg(A_IRQ_ENABLE, 32'h020);
    idle(3);
    if (irq !== 1'b1) fail("irq low with CANCEL enabled");
    write_reg(A_IRQ_STATUS, 32'h020);
    idle(3);
    if (irq !== 1'b0) fail("irq high after the last bit cleared");
    read_check(A_IRQ_STATUS);

    // Random events and clears
    write_reg(A_IRQ_ENABLE, 32'h1FF);
    for (int r = 0; r < 40; r++) begin
      random_events($urandom_range(1, 4), 2);
      read_check(A_IRQ_STATUS);
      bit_index = $urandom_range(8);
      write_reg(A_IRQ_STATUS, 32'(1) << bit_index | 32'($urandom_range(511)));
    end
    read_check(A_IRQ_STATUS);
  endtask

  // Waits for the end of a datapath clear and checks its length
  task automatic watch_clear(output int length);
    length = 0;
    while (!csr_clear) @(negedge clk);
    while (csr_clear) begin
      if (!csr_quiesce) fail("clear without quiesce");
      length++;
      @(negedge clk);
    end
    if (length != 16) fail($sformatf("clear lasted %0d cycles", length));
    if (csr_quiesce) fail("quiesce still high after the clear");
  endtask

  task automatic test_dp_reset();
    int length;
    longint release_cycle;

    // Registers that must survive
    write_reg(16'h1000, 32'hC0A8_0001);
    write_reg(16'h1004, 32'h8000_1234);
    write_reg(16'h0428, 32'h0000_0305);
    write_reg(16'h0104, 32'h0000_0106);
    write_reg(A_IRQ_ENABLE, 32'h003);
    random_events(100, 20);

    // Waits for both idle inputs
    msg_idle = 1'b0;
    write_reg(A_CTRL, 32'h3);
    if (!csr_quiesce) fail("quiesce not raised after SW_RESET");
    read_check(A_CTRL);
    read_check(A_STATUS);
    idle(30);
    if (csr_clear) fail("clear while msg_idle is low");
    msg_idle = 1'b1;
    req_idle = 1'b0;
    write_reg(A_CTRL, 32'h2);
    write_reg(A_CTRL, 32'h3);
    idle(30);
    if (csr_clear) fail("clear while req_idle is low");
    if (!csr_quiesce) fail("quiesce dropped while waiting");
    read_check(A_CTRL);
    req_idle = 1'b1;
    watch_clear(length);

    // Access in the first cycle after the clear
    release_cycle = cyc;
    read_check(A_CTRL);
    if (apb_setup_cycle != release_cycle) fail("first access after the clear was delayed");
    read_check(A_IRQ_STATUS);
    read_check(16'h1000);
    read_check(16'h1004);
    read_check(16'h0428);
    read_check(16'h0104);
    read_counters();
    check_outputs();
    write_reg(A_IRQ_STATUS, 32'h1);

    // Writing 0 has no effect, and a second reset works
    write_reg(A_CTRL, 32'h1);
    idle(5);
    if (csr_quiesce) fail("quiesce after writing SW_RESET 0");
    write_reg(A_CTRL, 32'h2);
    watch_clear(length);
    write_reg(A_CTRL, 32'h1);
    read_check(A_CTRL);

    // Datapath reset during a channel reset ends both
    write_reg(A_CHAN_RESET, 32'h8000_0011);
    idle(4);
    read_check(A_STATUS);
    write_reg(A_CTRL, 32'h3);
    watch_clear(length);
    read_check(A_STATUS);
    read_check(A_IRQ_STATUS);
    read_check(A_CHAN_RESET);
    if (m_irq_status[1:0] != 2'b11) fail("both done bits expected");
  endtask

  task automatic test_chan_reset();
    int pulses;
    longint start_cycle;

    // Start, busy from the write on, and end
    pulses = chan_rst_pulses;
    write_reg(A_CHAN_RESET, 32'h8000_0005);
    start_cycle = cyc;
    read_check(A_CHAN_RESET);
    if (apb_setup_cycle != start_cycle) fail("read after the start was not back to back");
    read_check(A_STATUS);
    if (chan_rst_pulses != pulses + 1) fail("no single channel reset pulse");
    if (last_rst_channel != 6'd5) fail("channel reset pulse for the wrong channel");

    // Writes while busy are ignored with an error
    write_reg(A_CHAN_RESET, 32'h8000_0009);
    write_reg(A_CHAN_RESET, 32'h0000_0003);
    read_check(A_CHAN_RESET);
    idle(20);
    read_check(A_CHAN_RESET);
    if (chan_rst_pulses != pulses + 1) fail("channel reset pulse while busy");
    stub_release = 1'b1;
    @(negedge clk);
    stub_release = 1'b0;
    idle(2);
    read_check(A_CHAN_RESET);
    read_check(A_STATUS);
    read_check(A_IRQ_STATUS);
    if (!m_irq_status[1]) fail("CHAN_RESET_DONE not set");

    // A write without GO only stores the channel
    write_reg(A_CHAN_RESET, 32'h0000_002A);
    read_check(A_CHAN_RESET);
    idle(3);
    if (chan_rst_pulses != pulses + 1) fail("pulse without GO");

    // Back-to-back start and busy release
    stub_release = 1'b1;
    write_reg(A_CHAN_RESET, 32'h8000_003F);
    read_check(A_CHAN_RESET);
    stub_release = 1'b0;
    idle(2);
    read_check(A_CHAN_RESET);
    if (last_rst_channel != 6'd63) fail("channel 63 reset pulse missing");

    // Channel status with one wait state
    for (int ch = 0; ch < CHANNELS; ch++) begin
      read_check(16'(16'h3000 + 'h10 * ch));
      read_check(16'(16'h3004 + 'h10 * ch));
      read_check(16'(16'h3008 + 'h10 * ch));
    end
    read_check(16'h300C);
    read_check(16'h33FC);
    write_reg(16'h3000, 32'hFFFF_FFFF);
    write_reg(16'h3018, 32'hFFFF_FFFF);
    read_check(16'h3010);
    read_check(16'h3018);
  endtask

  task automatic test_hw_reset();
    int length;
    longint release_cycle;
    write_reg(A_CTRL, 32'h1);
    write_reg(A_IRQ_ENABLE, 32'h1FF);
    write_reg(A_TIME_INC, 32'h0000_1000);
    write_reg(16'h1C04, 32'h8000_5555);
    write_reg(16'h04E0, 32'h0000_0505);
    write_reg(16'h01FC, 32'h0000_0107);
    random_events(100, 30);

    // Reset in the access phase of a write, with a channel reset and a datapath reset pending
    write_reg(A_CHAN_RESET, 32'h8000_0001);
    msg_idle = 1'b0;
    write_reg(A_CTRL, 32'h3);
    psel   = 1'b1;
    pwrite = 1'b1;
    paddr  = 16'h1000;
    pwdata = 32'hFFFF_FFFF;
    @(negedge clk);
    penable = 1'b1;
    hw_reset(6);
    if (csr_quiesce || csr_clear || csr_chan_rst_valid) fail("reset outputs not idle");
    msg_idle = 1'b1;

    // Access in the first cycle after reset
    release_cycle = cyc;
    read_check(A_ID);
    if (apb_setup_cycle != release_cycle) fail("first access after reset was delayed");
    read_check(16'h1000);
    sweep_map();
    check_outputs();

    // Setup phase in reset and access phase after it, which completes with one wait state
    hw_reset(3);
    psel   = 1'b1;
    pwrite = 1'b0;
    paddr  = A_VERSION;
    #1 rst_n = 1'b0;
    @(negedge clk);
    rst_n   = 1'b1;
    penable = 1'b1;
    length  = 0;
    while (!pready && length < 4) begin
      @(negedge clk);
      length++;
    end
    if (!pready || prdata !== 32'h0001_0000 || pslverr)
      fail($sformatf("access after a setup in reset: PREADY %b data %h", pready, prdata));
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    read_check(A_ID);

    // Reset during the datapath clear
    write_reg(A_CTRL, 32'h2);
    while (!csr_clear) @(negedge clk);
    idle(5);
    hw_reset(3);
    release_cycle = cyc;
    write_reg(A_IRQ_ENABLE, 32'h1);
    if (apb_setup_cycle != release_cycle) fail("first access after reset was delayed");
    read_check(A_CTRL);
    read_check(A_IRQ_STATUS);
    write_reg(A_CTRL, 32'h2);
    watch_clear(length);
    read_check(A_IRQ_STATUS);
  endtask

  task automatic test_random();
    logic [15:0] address;
    logic [31:0] rdata;
    int kind;
    for (int n = 0; n < 4000; n++) begin
      kind = $urandom_range(99);
      if (kind < 10) address = 16'($urandom_range('h0000, 'h002C)) & 16'hFFFC;
      else if (kind < 20) address = 16'($urandom_range('h0030, 'h00FC)) & 16'hFFFC;
      else if (kind < 30) address = 16'($urandom_range('h0100, 'h04FC)) & 16'hFFFC;
      else if (kind < 60) address = 16'($urandom_range('h1000, 'h1FFC)) & 16'hFFFC;
      else if (kind < 70) address = 16'($urandom_range('h2000, 'h21FC)) & 16'hFFFC;
      else if (kind < 80) address = 16'($urandom_range('h3000, 'h33FC)) & 16'hFFFC;
      else if (kind < 85) address = 16'($urandom);
      else address = 16'($urandom_range('h0400, 'h04FC));

      // Resets are left to the directed tests
      if ($urandom_range(1)) write_reg(address, random_data(address));
      else read_check(address);
      if ($urandom_range(9) == 0) random_events($urandom_range(1, 20), 20);
      if ($urandom_range(3) == 0) idle($urandom_range(1, 3));
      if ($urandom_range(19) == 0) hold_free_words = 14'($urandom_range(0, 8192));
      if (n % 500 == 0) check_outputs();
    end
    sweep_map();
    check_outputs();
  endtask

  // STALE CHANNELS
  // The register map allows a stale bit to rise from STALE_TIMEOUT to STALE_TIMEOUT + 66
  // cycles after the later of the channel's last header record and the last STALE_TIMEOUT
  // write. check_stale measures the early side from the header alone, which is looser, and
  // csr_stale_write checks it from the write.
  localparam int STALE_LATE = 66;
  int stale_offsets[10] = '{36, 38, 39, 40, 41, 42, 60, 90, 104, 110};
  longint last_header                                                   [CHANNELS];
  logic   armed                                                         [CHANNELS];
  longint timeout_written = 0;  // cycle of the last STALE_TIMEOUT write

  task automatic stale_reset_model();
    for (int ch = 0; ch < CHANNELS; ch++) begin
      last_header[ch] = 0;
      armed[ch]       = 1'b0;
    end
  endtask

  // Headers of up to four lines in one cycle, channel -1 for none
  task automatic headers(input int ch_a, input int ch_b, input int ch_r, input int ch_rec);
    int chans[4] = '{ch_a, ch_b, ch_r, ch_rec};
    for (int l = 0; l < LINES; l++) begin
      rx_hdr_valid[l] = (chans[l] >= 0);
      rx_hdr_channel[l*6+:6] = (chans[l] >= 0) ? 6'(chans[l]) : 6'($urandom);
      if (chans[l] >= 0) begin
        last_header[chans[l]] = cyc;
        armed[chans[l]] = 1'b1;
      end
    end
    @(negedge clk);
    rx_hdr_valid = '0;
  endtask

  // Reads both stale words and checks every bit against the allowed window
  task automatic check_stale(input longint timeout, output logic [63:0] stale);
    longint setup;
    read_check(16'h0058);
    setup = apb_setup_cycle;
    stale[31:0] = last_rdata;
    read_check(16'h005C);
    stale[63:32] = last_rdata;
    for (int ch = 0; ch < CHANNELS; ch++) begin
      automatic longint age = setup - last_header[ch];
      automatic longint since_write = setup - timeout_written;
      if (stale[ch] && (!armed[ch] || timeout == 0 || age < timeout))
        fail($sformatf("channel %0d stale after %0d cycles, timeout %0d", ch, age, timeout));
      if (!stale[ch] && armed[ch] && timeout != 0 && age > timeout + STALE_LATE + 2 &&
          since_write > timeout + STALE_LATE + 2)
        fail($sformatf("channel %0d not stale after %0d cycles, timeout %0d", ch, age, timeout));
    end
  endtask

  task automatic test_stale();
    logic [63:0] stale;
    longint start;
    stale_loose = 1'b1;
    stale_reset_model();
    write_reg(A_IRQ_ENABLE, 32'h040);
    write_reg(16'h0054, 32'd200);

    // Channels without a packet since reset are not watched
    idle(300);
    check_stale(200, stale);
    if (stale != 0) fail("unarmed channel stale");

    // One channel, rise within the window, interrupt, cleared by its next packet
    headers(5, -1, -1, -1);
    start = cyc;
    do begin
      check_stale(200, stale);
    end while (!stale[5] && cyc - start < 400);
    if (stale != 64'h20) fail($sformatf("stale %h, expected channel 5 alone", stale));
    read_check(A_IRQ_STATUS);
    if (!last_rdata[6]) fail("STALE interrupt not set");
    idle(2);
    if (irq !== 1'b1) fail("irq low with STALE set and enabled");
    write_reg(A_IRQ_STATUS, 32'h040);
    read_check(A_IRQ_STATUS);
    if (last_rdata[6]) fail("STALE interrupt not cleared");
    headers(-1, -1, 5, -1);
    check_stale(200, stale);
    if (stale[5]) fail("channel 5 stale after its packet");

    // Four lines in one cycle, and the same channel on two lines
    headers(40, 41, 42, 43);
    headers(63, 63, 0, -1);
    idle(320);
    check_stale(200, stale);
    if (stale != 64'h8000_0F00_0000_0021) fail($sformatf("stale %h", stale));

    // Traffic just inside the timeout keeps a channel fresh
    headers(7, -1, -1, -1);
    for (int n = 0; n < 8; n++) begin
      idle(190);
      headers(-1, 7, -1, -1);
      check_stale(200, stale);
      if (stale[7]) fail("channel 7 stale with traffic inside the timeout");
    end

    // A timeout of 0 clears every bit and watches nothing
    write_reg(16'h0054, 32'd0);
    idle(2);
    check_stale(0, stale);
    if (stale != 0) fail("stale bits left with detection off");
    idle(400);
    check_stale(0, stale);
    if (stale != 0) fail("stale bits with detection off");

    // Short timeout with random traffic on every line
    write_reg(16'h0054, 32'd64);
    timeout_written = cyc;
    for (int c = 0; c < 6000; c++) begin
      int chans[4];
      for (int l = 0; l < LINES; l++)
      chans[l] = ($urandom_range(99) < 3) ? $urandom_range(CHANNELS - 1) : -1;
      headers(chans[0], chans[1], chans[2], chans[3]);
      if (c % 40 == 0) check_stale(64, stale);
    end
    read_check(A_IRQ_STATUS);

    // Header in the cycle of a scan, for every phase of the scan
    write_reg(16'h0054, 32'd3);
    timeout_written = cyc;
    for (int n = 0; n < 200; n++) begin
      headers(9, -1, -1, -1);
      idle($urandom_range(0, 5));
      check_stale(3, stale);
    end
  endtask

  // STALE_TIMEOUT WRITES
  // A bit rises no earlier than STALE_TIMEOUT cycles after the later of the channel's last
  // header and the last STALE_TIMEOUT write, and no later than 66 cycles after that.
  longint stale_write_setup = 0;  // setup cycle of the last STALE_TIMEOUT write

  task automatic write_stale_timeout(input logic [31:0] value);
    write_reg(16'h0054, value);
    stale_write_setup = apb_setup_cycle;
  endtask

  task automatic check_stale_since_write(input longint timeout, output logic [63:0] stale);
    longint setup[2];
    read_check(16'h0058);
    setup[0] = apb_setup_cycle;
    stale[31:0] = last_rdata;
    read_check(16'h005C);
    setup[1] = apb_setup_cycle;
    stale[63:32] = last_rdata;
    for (int ch = 0; ch < CHANNELS; ch++) begin
      automatic longint base = (last_header[ch] > stale_write_setup) ? last_header[ch] :
          stale_write_setup;
      automatic longint age = setup[ch/32] - base;
      if (stale[ch] && (!armed[ch] || timeout == 0 || age < timeout))
        fail($sformatf("channel %0d stale %0d cycles after its last header or STALE_TIMEOUT write, timeout %0d",
                       ch, age, timeout));
      if (!stale[ch] && armed[ch] && timeout != 0 && age > timeout + STALE_LATE + 2)
        fail($sformatf("channel %0d not stale %0d cycles after its last header or STALE_TIMEOUT write, timeout %0d",
                       ch, age, timeout));
    end
  endtask

  // Reads every few cycles until the channel's bit rises or the window has passed
  task automatic watch_stale_since_write(input longint timeout, input int ch, input int cycles);
    logic [63:0] stale;
    longint start = cyc;
    do begin
      idle(7);
      check_stale_since_write(timeout, stale);
    end while (!stale[ch] && cyc - start < cycles);
    if (!stale[ch]) fail($sformatf("channel %0d never stale", ch));
  endtask

  task automatic test_stale_write();
    logic [63:0] stale;
    stale_loose = 1'b1;
    stale_reset_model();

    // Header, 400 idle cycles with detection off, then a timeout of 300
    headers(0, -1, -1, -1);
    idle(400);
    write_stale_timeout(32'd300);
    watch_stale_since_write(300, 0, 450);
    write_stale_timeout(32'd0);
    check_stale_since_write(0, stale);

    // Header, a timeout of 300, the same value written again 150 cycles later
    headers(1, -1, -1, -1);
    idle(20);
    write_stale_timeout(32'd300);
    idle(150);
    write_stale_timeout(32'd300);
    watch_stale_since_write(300, 1, 500);

    // A shorter timeout written over a longer one restarts from the write
    headers(2, 3, -1, -1);
    idle(100);
    write_stale_timeout(32'd400);
    idle(200);
    write_stale_timeout(32'd150);
    watch_stale_since_write(150, 2, 300);

    // Writes every 250 cycles keep every channel fresh with a timeout of 300
    write_stale_timeout(32'd0);
    headers(4, 5, 6, 7);
    for (int n = 0; n < 6; n++) begin
      write_stale_timeout(32'd300);
      repeat (12) begin
        idle(13);
        check_stale_since_write(300, stale);
      end
      if (stale != 0) fail($sformatf("stale %h with a STALE_TIMEOUT write every 250 cycles", stale));
    end
    watch_stale_since_write(300, 4, 450);

    // Writes with headers of other channels around them
    for (int n = 0; n < 20; n++) begin
      automatic int timeout = $urandom_range(40, 120);
      headers($urandom_range(CHANNELS - 1), -1, $urandom_range(CHANNELS - 1), -1);
      idle($urandom_range(0, 40));
      write_stale_timeout(32'(timeout));
      for (int c = 0; c < 12; c++) begin
        idle($urandom_range(1, 20));
        check_stale_since_write(timeout, stale);
      end
    end
  endtask

  // TWO WRITERS
  // The meeting points of the register unit, each at several offsets.
  task automatic test_meet();
    logic [63:0] stale;

    // CHAN_RESET written around the cycle the busy flag falls: the setup phase decides
    for (int d = 0; d < 6; d++) begin
      write_reg(A_CHAN_RESET, 32'h8000_0000 | d);
      idle(3);
      fork
        begin
          idle(d);
          stub_release = 1'b1;
          @(negedge clk);
          stub_release = 1'b0;
        end
        begin
          idle(2);
          write_reg(A_CHAN_RESET, 32'h8000_0010 | d);
        end
      join
      idle(3);
      read_check(A_CHAN_RESET);
      read_check(A_STATUS);
      stub_release = 1'b1;
      @(negedge clk);
      stub_release = 1'b0;
      idle(3);
      read_check(A_CHAN_RESET);
      read_check(A_IRQ_STATUS);
      write_reg(A_IRQ_STATUS, 32'h002);
      read_check(A_IRQ_STATUS);
    end

    // STALE_TIMEOUT written to 0 around the expiry of a channel
    stale_loose = 1'b1;
    stale_reset_model();
    foreach (stale_offsets[i]) begin
      write_reg(16'h0054, 32'd40);
      timeout_written = cyc;
      headers(11, -1, -1, -1);
      idle(stale_offsets[i]);
      write_reg(16'h0054, 32'd0);
      check_stale(0, stale);
      if (stale != 0) fail($sformatf("stale %h after STALE_TIMEOUT 0 at offset %0d", stale, stale_offsets[i]));
      idle(80);
      check_stale(0, stale);
      if (stale != 0) fail($sformatf("stale %h with detection off", stale));
      write_reg(A_IRQ_STATUS, 32'h040);
    end
  endtask

  // MAIN
  initial begin
    int seed = 1;
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("res=%s", res_file));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    process::self().srandom(seed);

    // Reset released between edges, first access in the next cycle
    #1 rst_n = 1'b0;
    repeat (4) @(negedge clk);
    #3 rst_n = 1'b1;
    @(negedge clk);

    case (test_name)
      "csr_regs":       test_regs();
      "csr_access":     test_access();
      "csr_time":       test_time();
      "csr_counters":   test_counters();
      "csr_irq":        test_irq();
      "csr_dp_reset":   test_dp_reset();
      "csr_chan_reset": test_chan_reset();
      "csr_hw_reset":   test_hw_reset();
      "csr_random":     test_random();
      "csr_stale":      test_stale();
      "csr_stale_write": test_stale_write();
      "csr_meet":       test_meet();
      default:          fail($sformatf("unknown test '%s'", test_name));
    endcase
    idle(5);
    if (apb_done == 0 && errors == 0) fail("no APB transfer ran");
    finish_test();
  end

endmodule
