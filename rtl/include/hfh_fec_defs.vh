// Widths and record layouts shared by the FEC units inside hfh_fec.

// SIZES
localparam HFH_FEC_POSITIONS = 64;       // positions of a block, n at most 64
localparam HFH_FEC_SUS_PER_SLOT = 16;    // suspect rows of a slot
localparam HFH_FEC_SUS_IDX_W = 4;
localparam HFH_FEC_COLS_PER_WORD = 8;    // columns of a syndrome word
localparam HFH_FEC_COLS_PER_SUS = 32;    // columns of a suspect word
localparam HFH_FEC_COL_W = 11;           // column index, 0 to 1,477
localparam HFH_FEC_WGT_W = 128;          // 16 weights of one position
localparam HFH_FEC_TRAILER_WORD = 184;   // syndrome word of columns 1,472 to 1,477

// SYNDROME WORD READS
// hfh_syn returns a word this many cycles after the read, from a register.
localparam HFH_FEC_SYN_RD_LAT = 2;

// JOB RECORD (hfh_syn to hfh_era and hfh_fix)
localparam HFH_JOB_CHANNEL = 0;          // [5:0]
localparam HFH_JOB_BLOCK = 6;            // [13:6]
localparam HFH_JOB_N = 14;               // [20:14]
localparam HFH_JOB_K = 21;               // [27:21]
localparam HFH_JOB_B = 28;               // [35:28]
localparam HFH_JOB_SLOW = 36;            // 0 fast path, 1 slow path
localparam HFH_JOB_ERASE = 37;           // [100:37] erased positions
localparam HFH_JOB_SUSPECT = 101;        // [164:101] suspect positions
localparam HFH_JOB_REBUILD = 165;        // [228:165] data positions hfh_fix rebuilds
localparam HFH_JOB_SUS_POS = 229;        // [324:229] position of suspect row i at 6i
localparam HFH_JOB_SUS_USED = 325;       // [340:325] suspect row i holds a stored copy
localparam HFH_FEC_JOB_W = 341;

// SLOW-PATH COLUMN FORMAT
// After hfh_kes a column holds its e erasure values in increasing position order, then
// up to t pairs of (position with this bit set, error value), then zero bytes.
localparam HFH_FEC_PAIR_FLAG = 8'h80;

// REBUILT PACKET RECORD (inside hfh_fix)
localparam HFH_REC_SLOT = 0;             // [1:0]
localparam HFH_REC_BUF = 2;              // rebuild buffer of the slot
localparam HFH_REC_POS = 3;              // [8:3]
localparam HFH_REC_LEN = 9;              // [24:9] length from the trailer
localparam HFH_REC_CRC = 25;             // [56:25] CRC-32 from the trailer
localparam HFH_REC_NZ_ANY = 57;          // a payload column is non-zero
localparam HFH_REC_NZ_LAST = 58;         // [68:58] last non-zero payload column
localparam HFH_FEC_REC_W = 69;
