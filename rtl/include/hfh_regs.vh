// Register addresses and field positions of the APB register file.

// CONTROL BLOCK
localparam [15:0] HFH_REG_ID            = 16'h0000;
localparam [15:0] HFH_REG_VERSION       = 16'h0004;
localparam [15:0] HFH_REG_CTRL          = 16'h0008;
localparam [15:0] HFH_REG_STATUS        = 16'h000C;
localparam [15:0] HFH_REG_CHAN_RESET    = 16'h0010;
localparam [15:0] HFH_REG_TIME_INC      = 16'h0014;
localparam [15:0] HFH_REG_TIME_LO       = 16'h0018;
localparam [15:0] HFH_REG_TIME_HI       = 16'h001C;
localparam [15:0] HFH_REG_IRQ_STATUS    = 16'h0020;
localparam [15:0] HFH_REG_IRQ_ENABLE    = 16'h0024;
localparam [15:0] HFH_REG_COUNTER_CLEAR = 16'h0028;

// SETTINGS OF THE GAP, FEC, HOLD AND REQUEST UNITS
localparam [15:0] HFH_REG_SKEW_WINDOW   = 16'h0030;
localparam [15:0] HFH_REG_FEC_WAIT      = 16'h0034;
localparam [15:0] HFH_REG_GAP_TIMEOUT   = 16'h0038;
localparam [15:0] HFH_REG_RETRY_LIMIT   = 16'h003C;
localparam [15:0] HFH_REG_REQ_RETRY     = 16'h0040;
localparam [15:0] HFH_REG_REQ_RATE      = 16'h0044;
localparam [15:0] HFH_REG_FEC_B         = 16'h0048;
localparam [15:0] HFH_REG_FEC_SETTLE    = 16'h004C;
localparam [15:0] HFH_REG_BLOCK_TIMEOUT = 16'h0050;
localparam [15:0] HFH_REG_STALE_TIMEOUT = 16'h0054;
localparam [15:0] HFH_REG_CHAN_STALE_LO = 16'h0058;
localparam [15:0] HFH_REG_CHAN_STALE_HI = 16'h005C;
localparam [15:0] HFH_REG_HOLD_TIMEOUT  = 16'h0060;
localparam [15:0] HFH_REG_HOLD_FREE     = 16'h0064;
localparam [15:0] HFH_REG_REQ_SRC_MAC_LO = 16'h0068;
localparam [15:0] HFH_REG_REQ_SRC_MAC_HI = 16'h006C;
localparam [15:0] HFH_REG_REQ_DST_MAC_LO = 16'h0070;
localparam [15:0] HFH_REG_REQ_DST_MAC_HI = 16'h0074;
localparam [15:0] HFH_REG_REQ_SRC_ADDR  = 16'h0078;
localparam [15:0] HFH_REG_REQ_SRC_PORT  = 16'h007C;
localparam [15:0] HFH_REG_REQ_SERVER    = 16'h0080;  // + 8 p
localparam [15:0] HFH_REG_REQ_SERVER_STEP = 16'h0008;
localparam [15:0] HFH_REG_REQ_SERVER_ADDR = 16'h0000;  // offsets inside a profile
localparam [15:0] HFH_REG_REQ_SERVER_PORT = 16'h0004;
localparam [15:0] HFH_REG_SETTINGS_LAST = 16'h00BC;

// ARRAYS
localparam [15:0] HFH_REG_CHAN_CFG      = 16'h0100;  // + 4 ch
localparam [15:0] HFH_REG_CHAN_CFG_STEP = 16'h0004;
localparam [15:0] HFH_REG_PROF          = 16'h0400;  // + 0x20 p
localparam [15:0] HFH_REG_PROF_STEP     = 16'h0020;
localparam [15:0] HFH_REG_PROF_SESSION  = 16'h0000;  // offsets inside a profile
localparam [15:0] HFH_REG_PROF_SEQ      = 16'h0004;
localparam [15:0] HFH_REG_PROF_COUNT    = 16'h0008;
localparam [15:0] HFH_REG_PROF_MSG      = 16'h000C;
localparam [15:0] HFH_REG_PROF_EOS      = 16'h0010;
localparam [15:0] HFH_REG_TBL           = 16'h1000;  // + 0x400 line + 8 e
localparam [15:0] HFH_REG_TBL_LINE_STEP = 16'h0400;
localparam [15:0] HFH_REG_TBL_STEP      = 16'h0008;
localparam [15:0] HFH_REG_TBL_ADDR      = 16'h0000;  // offsets inside an entry
localparam [15:0] HFH_REG_TBL_PORT      = 16'h0004;
localparam [15:0] HFH_REG_LINE_CNT      = 16'h2000;  // + 0x40 line + 4 i
localparam [15:0] HFH_REG_LINE_CNT_STEP = 16'h0040;
localparam [15:0] HFH_REG_BLOCK_CNT     = 16'h2100;  // + 4 i
localparam [15:0] HFH_REG_FX_CNT        = 16'h2180;  // + 4 i
localparam [15:0] HFH_REG_CHAN_STAT     = 16'h3000;  // + 0x10 ch
localparam [15:0] HFH_REG_CHAN_STAT_STEP = 16'h0010;
localparam [15:0] HFH_REG_CHAN_EXPECT_LO = 16'h0000;  // offsets inside a channel
localparam [15:0] HFH_REG_CHAN_EXPECT_HI = 16'h0004;
localparam [15:0] HFH_REG_CHAN_STATE    = 16'h0008;

// RESET VALUES
localparam [31:0] HFH_RST_PROF_SESSION  = 32'h0000_0A00;
localparam [31:0] HFH_RST_PROF_SEQ      = 32'h0000_080A;
localparam [31:0] HFH_RST_PROF_COUNT    = 32'h0000_0212;
localparam [31:0] HFH_RST_PROF_MSG      = 32'h0000_0214;
localparam [31:0] HFH_RST_PROF_EOS      = 32'h0001_FFFF;
localparam [31:0] HFH_RST_SKEW_WINDOW   = 32'h0000_0100;
localparam [31:0] HFH_RST_FEC_WAIT      = 32'h0000_4E20;
localparam [31:0] HFH_RST_GAP_TIMEOUT   = 32'h0003_0000;
localparam [31:0] HFH_RST_RETRY_LIMIT   = 32'h0000_0003;
localparam [31:0] HFH_RST_REQ_RETRY     = 32'h0000_4000;
localparam [31:0] HFH_RST_REQ_RATE      = 32'h0000_0040;
localparam [31:0] HFH_RST_FEC_B         = 32'h0000_0000;
localparam [31:0] HFH_RST_FEC_SETTLE    = 32'h0000_0400;
localparam [31:0] HFH_RST_BLOCK_TIMEOUT = 32'h0001_0000;
localparam [31:0] HFH_RST_STALE_TIMEOUT = 32'h0000_0000;
localparam [31:0] HFH_RST_HOLD_TIMEOUT  = 32'h0003_0000;

// SETTING WIDTHS
localparam HFH_SKEW_WINDOW_W      = 16;
localparam HFH_FEC_WAIT_W         = 24;
localparam HFH_GAP_TIMEOUT_W      = 24;
localparam HFH_RETRY_LIMIT_W      = 4;
localparam HFH_REQ_RETRY_W        = 24;
localparam HFH_REQ_RATE_W         = 16;
localparam HFH_FEC_B_W            = 8;
localparam HFH_FEC_SETTLE_W       = 16;
localparam HFH_BLOCK_TIMEOUT_W    = 24;
localparam HFH_STALE_TIMEOUT_W    = 32;
localparam HFH_HOLD_TIMEOUT_W     = 24;
localparam HFH_MAC_W              = 48;
localparam HFH_IP_ADDR_W          = 32;
localparam HFH_UDP_PORT_W         = 16;

// CTRL AND STATUS
localparam HFH_CTRL_ENABLE        = 0;
localparam HFH_CTRL_SW_RESET      = 1;
localparam HFH_CTRL_REC_UNSOLICITED = 2;
localparam HFH_STATUS_DP_BUSY     = 0;
localparam HFH_STATUS_CHAN_BUSY   = 1;

// CHAN_RESET
localparam HFH_CHAN_RESET_CH_LSB  = 0;   // [5:0]
localparam HFH_CHAN_RESET_GO      = 31;  // GO on write, BUSY on read

// IRQ_STATUS AND IRQ_ENABLE
localparam HFH_IRQ_DP_RESET_DONE   = 0;
localparam HFH_IRQ_CHAN_RESET_DONE = 1;
localparam HFH_IRQ_HOLD_DROP       = 2;
localparam HFH_IRQ_MSG_OVERFLOW    = 3;
localparam HFH_IRQ_PARSE_ERROR     = 4;
localparam HFH_IRQ_CANCEL          = 5;
localparam HFH_IRQ_STALE           = 6;
localparam HFH_IRQ_DECODE_FAIL     = 7;
localparam HFH_IRQ_SLOT_SHORTAGE   = 8;
localparam HFH_IRQ_N               = 9;

// Receiver events that raise PARSE_ERROR, indexed by HFH_RX_EV_*
localparam [13:0] HFH_PARSE_ERROR_EVENTS = 14'h1CDC;

// CHAN_CFG
localparam HFH_CHAN_CFG_PROF_LSB  = 0;   // [2:0]
localparam HFH_CHAN_CFG_FEC_EN    = 8;

// PROFILE FIELDS
localparam HFH_PROF_OFF_LSB       = 0;   // [7:0] in SESSION, SEQ, COUNT and MSG
localparam HFH_PROF_WIDTH_LSB     = 8;   // [11:8] SESSION and SEQ, [9:8] COUNT and MSG
localparam HFH_PROF_LE            = 16;  // SEQ, COUNT and MSG
localparam HFH_PROF_LEN_INCL      = 17;  // MSG
localparam HFH_PROF_EOS_VAL_LSB   = 0;   // [15:0]
localparam HFH_PROF_EOS_EN        = 16;

// TBL_PORT
localparam HFH_TBL_PORT_LSB       = 0;   // [15:0]
localparam HFH_TBL_VALID          = 31;

// COUNTER INDEXES
localparam HFH_LINE_CNT_N         = 14;  // same order as HFH_RX_EV_*
localparam HFH_BLOCK_CNT_N        = 13;  // same order as HFH_AM_EV_*
localparam HFH_FX_CNT_N           = 14;  // same order as HFH_FX_EV_*

// CHAN_STATE
localparam HFH_CHAN_STATE_VALID   = 0;
localparam HFH_CHAN_STATE_RESETTING = 1;
localparam HFH_CHAN_STATE_PENDING = 2;
localparam HFH_CHAN_STATE_LANES_LSB = 3;  // [5:3]
localparam HFH_CHAN_STATE_W       = 6;
