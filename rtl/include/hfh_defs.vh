// Shared widths, field positions and encodings of the feed handler.

// SIZES
localparam HFH_LINES       = 4;          // A, B, R, recovery
localparam HFH_LINE_W      = 2;
localparam HFH_LINE_A      = 2'd0;
localparam HFH_LINE_B      = 2'd1;
localparam HFH_LINE_R      = 2'd2;
localparam HFH_LINE_REC    = 2'd3;

localparam HFH_LANES       = 6;          // four lines, fix, hold
localparam HFH_LANE_W      = 3;
localparam HFH_LANE_FIX    = 3'd4;
localparam HFH_LANE_HOLD   = 3'd5;

localparam HFH_CHANNELS    = 64;
localparam HFH_CH_W        = 6;
localparam HFH_PROFILES    = 8;
localparam HFH_PROF_IDX_W  = 3;

localparam HFH_DATA_W      = 64;
localparam HFH_KEEP_W      = 8;
localparam HFH_SEQ_W       = 64;
localparam HFH_CNT_W       = 16;
localparam HFH_SESS_W      = 80;         // up to 10 bytes
localparam HFH_TS_W        = 64;
localparam HFH_TAG_W       = 4;          // per-line packet tag, wraps
localparam HFH_PLEN_W      = 11;         // UDP payload bytes, up to 1,494 on R
localparam HFH_POFF_W      = 3;          // byte lane of payload byte 0
localparam HFH_MOFF_W      = 8;          // first-message offset
localparam HFH_SKIP_W      = 16;

// Largest frames, bytes without FCS
localparam HFH_MAX_FRAME     = 1518;
localparam HFH_MAX_FRAME_R   = 1536;
localparam HFH_MAX_PAYLOAD   = 1472;
localparam HFH_FIELD_LIMIT   = 64;       // fields and first message lie in payload bytes 0..63

// ETHERNET, IPV4, UDP
localparam HFH_ETYPE_IPV4  = 16'h0800;
localparam HFH_ETYPE_VLAN  = 16'h8100;
localparam HFH_IP_PROTO_UDP = 8'd17;

// PIPELINE
localparam HFH_RX_HDR_LAT    = 3;        // decision beat to header record

// RADIO FEC HEADER
localparam HFH_FEC_HDR_BYTES = 16;
localparam HFH_FEC_TYPE_DATA   = 1'b0;
localparam HFH_FEC_TYPE_PARITY = 1'b1;
localparam HFH_FEC_POS_W     = 6;
localparam HFH_FEC_BLK_W     = 8;
localparam HFH_FEC_KN_W      = 7;        // k and n, n up to 64
localparam HFH_FEC_MAX_N     = 64;
localparam HFH_FEC_MAX_PARITY = 16;
localparam HFH_CODE_COLUMNS  = 1478;

// PROFILE RECORD
// One profile as seen by the datapath, packed by hfh_csr.
localparam HFH_PF_SESS_OFF   = 0;        // [7:0] session offset
localparam HFH_PF_SESS_W     = 8;        // [11:8] session width, 0 to 10 bytes
localparam HFH_PF_SEQ_OFF    = 12;       // [19:12] sequence offset
localparam HFH_PF_SEQ_W      = 20;       // [23:20] sequence width, 1 to 8 bytes
localparam HFH_PF_SEQ_LE     = 24;       // [24] sequence little-endian
localparam HFH_PF_CNT_OFF    = 25;       // [32:25] count offset
localparam HFH_PF_CNT_W      = 33;       // [34:33] count width, 0 to 2 bytes
localparam HFH_PF_CNT_LE     = 35;       // [35]
localparam HFH_PF_MSG_OFF    = 36;       // [43:36] first-message offset
localparam HFH_PF_LEN_W      = 44;       // [45:44] length field width, 1 or 2 bytes
localparam HFH_PF_LEN_LE     = 46;       // [46]
localparam HFH_PF_LEN_INCL   = 47;       // [47] length counts its own field
localparam HFH_PF_EOS_EN     = 48;       // [48]
localparam HFH_PF_EOS_VAL    = 49;       // [64:49] end-of-session count value
localparam HFH_PROF_W        = 65;

// HEADER RECORD KINDS
localparam HFH_KIND_W        = 3;
localparam HFH_KIND_DATA     = 3'd0;     // count > 0
localparam HFH_KIND_HEARTBEAT = 3'd1;    // count == 0
localparam HFH_KIND_EOS      = 3'd2;     // end of session
localparam HFH_KIND_PARITY   = 3'd3;     // radio parity packet
localparam HFH_KIND_DROP     = 3'd4;     // malformed after its beats started

// OUTPUT SIDEBAND
localparam HFH_OU_CH_LSB     = 0;        // [5:0] channel
localparam HFH_OU_SEQ_LSB    = 6;        // [69:6] sequence
localparam HFH_OU_TS_LSB     = 70;       // [133:70] arrival timestamp
localparam HFH_OU_RECOVERED  = 134;
localparam HFH_OU_GAP        = 135;
localparam HFH_OU_CANCEL     = 136;
localparam HFH_OU_SESSION    = 137;
localparam HFH_OUT_USER_W    = 138;

// ARBITER DECISIONS
localparam HFH_ACT_W         = 2;
localparam HFH_ACT_DISCARD   = 2'd0;
localparam HFH_ACT_DIRECT    = 2'd1;
localparam HFH_ACT_HOLD      = 2'd2;     // hold store, later
localparam HFH_ACT_SHADOW    = 2'd3;     // hold store, later

// RECEIVER COUNTER EVENTS
localparam HFH_RX_EV_FRAME      = 0;
localparam HFH_RX_EV_FCS_BAD    = 1;
localparam HFH_RX_EV_NOT_UDP    = 2;
localparam HFH_RX_EV_IP_CSUM    = 3;
localparam HFH_RX_EV_FRAGMENT   = 4;
localparam HFH_RX_EV_NO_CHANNEL = 5;
localparam HFH_RX_EV_MALFORMED  = 6;
localparam HFH_RX_EV_FEC_HDR    = 7;
localparam HFH_RX_EV_PARITY     = 8;
localparam HFH_RX_EV_ACCEPTED   = 9;
localparam HFH_RX_EV_FEC_MISMATCH = 10;
localparam HFH_RX_EV_TRUNCATED  = 11;
localparam HFH_RX_EV_OVERSIZE   = 12;
localparam HFH_RX_EV_DISABLED   = 13;
localparam HFH_RX_EV_N          = 14;

// ARBITER AND MESSAGE COUNTER EVENTS
localparam HFH_AM_EV_DIRECT      = 0;
localparam HFH_AM_EV_DUPLICATE   = 1;
localparam HFH_AM_EV_OLD_SESSION = 2;
localparam HFH_AM_EV_SESSION     = 3;
localparam HFH_AM_EV_CANCEL      = 4;
localparam HFH_AM_EV_GAP         = 5;
localparam HFH_AM_EV_HOLD_DROP   = 6;
localparam HFH_AM_EV_MSG_OVERFLOW = 7;
localparam HFH_AM_EV_MSG_MALFORMED = 8;
localparam HFH_AM_EV_HEARTBEAT   = 9;
localparam HFH_AM_EV_EOS         = 10;
localparam HFH_AM_EV_CHAN_RESET_DROP = 11;
localparam HFH_AM_EV_MESSAGE     = 12;
localparam HFH_AM_EV_N           = 13;
localparam HFH_EV_CNT_W          = 3;     // events are counts per cycle

// TIME
localparam HFH_TIME_INC_RESET = 32'h0002_C71C;  // 2.7778 ns in 2^-16 ns units

// IDENTIFICATION
localparam HFH_ID_VALUE      = 32'h4846_4831;   // "HFH1"
localparam HFH_VERSION_VALUE = 32'h0001_0000;

// SOURCES OF THE HOLD STORE
// Gatherer g takes the packets of source g: lines 0 to 3 and the rebuilt packets of hfh_fix.
localparam HFH_SOURCES       = 5;
localparam HFH_SRC_FIX       = 3'd4;

// HOLD STORE
localparam HFH_HOLD_WORDS    = 8192;     // 256 KiB
localparam HFH_HOLD_WORD_W   = 256;      // four beats
localparam HFH_HOLD_WADDR_W  = 13;
localparam HFH_HOLD_FREE_W   = 14;       // free words, 0 to 8192
localparam HFH_HANDLES       = 1024;     // packet handles of the hold store
localparam HFH_HANDLE_W      = 10;
localparam HFH_SEGMENTS      = 4;        // segments, and so ranges, per channel
localparam HFH_SEG_W         = 2;

// SUSPECT ROWS
// One row per suspect position of a slot, 16 per slot, each the 1,478 column bytes of the
// copy as it entered the syndromes, stored as 47 words of 32 columns.
localparam HFH_SUS_ROWS      = 64;
localparam HFH_SUS_ROW_W     = 6;        // {slot, index}
localparam HFH_SUS_BEATS     = 185;      // 1,478 columns, 8 per beat, last beat 6 columns
localparam HFH_SUS_WORDS     = 47;
localparam HFH_SUS_BEAT_W    = 8;
localparam HFH_SUS_WORD_IDX_W = 6;

// FEC SLOTS AND SYNDROMES
localparam HFH_SLOTS         = 4;
localparam HFH_SLOT_W        = 2;
localparam HFH_SYN_PER_COL   = 16;       // n - k at most 16
localparam HFH_SYN_WORDS     = 185;      // slot words of 8 columns
localparam HFH_SYN_WORD_IDX_W = 8;
localparam HFH_SYN_WORD_W    = 1024;     // 8 columns x 16 syndromes x 8 bits
localparam HFH_COL_PAD_LEN   = 1472;     // column of the 16-bit length
localparam HFH_COL_CRC       = 1474;     // first column of the CRC-32
localparam HFH_GF_POLY       = 9'h11D;   // x^8+x^4+x^3+x^2+1

// RANGE EVENTS (hfh_hold to hfh_gap)
localparam HFH_RNG_W         = 2;
localparam HFH_RNG_OPEN      = 2'd0;     // new tentative range in a slot
localparam HFH_RNG_REAL      = 2'd1;     // range became real, bounds updated
localparam HFH_RNG_UPDATE    = 2'd2;     // bounds changed, state kept
localparam HFH_RNG_CLOSE     = 2'd3;     // filled, withdrawn or released

// GAP RELEASE REASONS (hfh_gap)
localparam HFH_REL_W         = 2;
localparam HFH_REL_TIMEOUT   = 2'd0;
localparam HFH_REL_RETRIES   = 2'd1;
localparam HFH_REL_OVERFLOW  = 2'd2;     // hold overflow or a fifth range

// FEC, HOLD, GAP AND REQUEST COUNTER EVENTS
localparam HFH_FX_EV_SLOT_SHORTAGE   = 0;
localparam HFH_FX_EV_BLOCKS_COMPLETE = 1;
localparam HFH_FX_EV_BLOCKS_FAST     = 2;
localparam HFH_FX_EV_BLOCKS_SLOW     = 3;
localparam HFH_FX_EV_DECODE_FAIL     = 4;
localparam HFH_FX_EV_CRC_FAIL        = 5;
localparam HFH_FX_EV_REBUILT         = 6;
localparam HFH_FX_EV_HOLD_OVERFLOW   = 7;
localparam HFH_FX_EV_RANGES_RELEASED = 8;
localparam HFH_FX_EV_REQUESTS        = 9;
localparam HFH_FX_EV_RETRIES         = 10;
localparam HFH_FX_EV_REPLIES         = 11;
localparam HFH_FX_EV_REPLIES_LATE    = 12;
localparam HFH_FX_EV_REPLIES_UNMATCHED = 13;
localparam HFH_FX_EV_N               = 14;
