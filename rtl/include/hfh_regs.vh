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
localparam [15:0] HFH_REG_LATER_FIRST   = 16'h0030;  // reads 0, no error
localparam [15:0] HFH_REG_LATER_LAST    = 16'h007C;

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

// CTRL AND STATUS
localparam HFH_CTRL_ENABLE        = 0;
localparam HFH_CTRL_SW_RESET      = 1;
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

// CHAN_STATE
localparam HFH_CHAN_STATE_VALID   = 0;
localparam HFH_CHAN_STATE_RESETTING = 1;
localparam HFH_CHAN_STATE_PENDING = 2;
localparam HFH_CHAN_STATE_LANES_LSB = 3;  // [5:3]
localparam HFH_CHAN_STATE_W       = 6;
