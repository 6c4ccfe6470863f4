// Page and count widths of the hold store.

localparam HFH_PAGES         = 1024;
localparam HFH_PAGE_W        = 10;
localparam HFH_PAGE_WORDS    = 8;        // 32 beats, 256 bytes
localparam HFH_PAGE_COUNT_W  = 11;       // 0 to 1,024 pages
localparam HFH_PAGES_W       = 4;        // pages of one packet or row
localparam HFH_ROW_PAGES     = 6;        // 47 words
localparam HFH_BEATS_W       = 8;        // beats of one packet
localparam HFH_WORDS_W       = 7;        // words of one packet
localparam HFH_HT_W          = HFH_PAGE_W + HFH_BEATS_W + 9;  // handle table {failed, keep, beats, head}
