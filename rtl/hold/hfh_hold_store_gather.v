// Write gatherer of one source: packs beats into memory words and keeps the packet records.

module hfh_hold_store_gather (
    clk,
    rst_n,
    clear,
    beat_valid,
    beat_ready,
    beat_data,
    beat_keep,
    beat_first,
    beat_last,
    dec_valid,
    dec_keep,
    dec_handle,
    pool_empty,
    spare_req,
    spare_grant,
    spare_page,
    mem_req,
    mem_grant,
    mem_addr,
    mem_data,
    mem_new_page,
    link_valid,
    link_page,
    fin_req,
    fin_grant,
    fin_handle,
    fin_keep,
    fin_free,
    fin_head,
    fin_pages,
    fin_beats,
    fin_last_keep,
    fin_failed,
    free_set,
    free_handle,
    query_handle,
    query_bound,
    query_queued,
    query_head_valid,
    query_head,
    query_words,
    query_final,
    query_beats,
    query_last_keep,
    query_failed,
    overflow
);

  `include "hfh_defs.vh"
  `include "hfh_hold_store_defs.vh"

  parameter integer STALL_EN = 0;  // 1: beat_ready may fall, for the fix source
  parameter integer QUERIES = 3;

  localparam integer RECORDS = 2;
  localparam integer DECS = 2;

  input wire clk;
  input wire rst_n;
  input wire clear;

  input wire beat_valid;
  output wire beat_ready;
  input wire [HFH_DATA_W-1:0] beat_data;
  input wire [HFH_KEEP_W-1:0] beat_keep;
  input wire beat_first;
  input wire beat_last;

  input wire dec_valid;
  input wire dec_keep;
  input wire [HFH_HANDLE_W-1:0] dec_handle;

  input wire pool_empty;
  output wire spare_req;
  input wire spare_grant;
  input wire [HFH_PAGE_W-1:0] spare_page;

  output wire mem_req;
  input wire mem_grant;
  output wire [HFH_HOLD_WADDR_W-1:0] mem_addr;
  output wire [HFH_HOLD_WORD_W-1:0] mem_data;
  output wire mem_new_page;
  output wire link_valid;
  output wire [HFH_PAGE_W-1:0] link_page;

  output wire fin_req;
  input wire fin_grant;
  output wire [HFH_HANDLE_W-1:0] fin_handle;
  output wire fin_keep;
  output wire fin_free;
  output wire [HFH_PAGE_W-1:0] fin_head;
  output wire [HFH_PAGES_W-1:0] fin_pages;
  output wire [HFH_BEATS_W-1:0] fin_beats;
  output wire [HFH_KEEP_W-1:0] fin_last_keep;
  output wire fin_failed;

  input wire free_set;
  input wire [HFH_HANDLE_W-1:0] free_handle;

  input wire [QUERIES*HFH_HANDLE_W-1:0] query_handle;
  output reg [QUERIES-1:0] query_bound;
  output reg [QUERIES-1:0] query_queued;
  output reg [QUERIES-1:0] query_head_valid;
  output reg [QUERIES*HFH_PAGE_W-1:0] query_head;
  output reg [QUERIES*HFH_WORDS_W-1:0] query_words;
  output reg [QUERIES-1:0] query_final;
  output reg [QUERIES*HFH_BEATS_W-1:0] query_beats;
  output reg [QUERIES*HFH_KEEP_W-1:0] query_last_keep;
  output reg [QUERIES-1:0] query_failed;

  output wire overflow;  // a beat or decision found no room

  localparam integer WQ_W = HFH_HOLD_WORD_W + 1;  // {last, word}

  // ---------------------------------------------------------------------------------------
  // RECORDS
  // ---------------------------------------------------------------------------------------

  // Record 0 is the oldest packet. Record 1 exists only once record 0 has its last beat.
  reg rec_valid_q[0:RECORDS-1];
  reg rec_decided_q[0:RECORDS-1];
  reg rec_keep_q[0:RECORDS-1];
  reg [HFH_HANDLE_W-1:0] rec_handle_q[0:RECORDS-1];
  reg rec_free_q[0:RECORDS-1];
  reg rec_ended_q[0:RECORDS-1];  // last beat received
  reg rec_written_q[0:RECORDS-1];  // last word written or dropped
  reg [HFH_BEATS_W-1:0] rec_beats_q[0:RECORDS-1];
  reg [HFH_KEEP_W-1:0] rec_last_keep_q[0:RECORDS-1];
  reg rec_head_v_q[0:RECORDS-1];
  reg [HFH_PAGE_W-1:0] rec_head_q[0:RECORDS-1];
  reg [HFH_WORDS_W-1:0] rec_words_q[0:RECORDS-1];
  reg [HFH_PAGES_W-1:0] rec_pages_q[0:RECORDS-1];
  reg rec_failed_q[0:RECORDS-1];

  reg rec_valid_n[0:RECORDS-1];
  reg rec_decided_n[0:RECORDS-1];
  reg rec_keep_n[0:RECORDS-1];
  reg [HFH_HANDLE_W-1:0] rec_handle_n[0:RECORDS-1];
  reg rec_free_n[0:RECORDS-1];
  reg rec_ended_n[0:RECORDS-1];
  reg rec_written_n[0:RECORDS-1];
  reg [HFH_BEATS_W-1:0] rec_beats_n[0:RECORDS-1];
  reg [HFH_KEEP_W-1:0] rec_last_keep_n[0:RECORDS-1];
  reg rec_head_v_n[0:RECORDS-1];
  reg [HFH_PAGE_W-1:0] rec_head_n[0:RECORDS-1];
  reg [HFH_WORDS_W-1:0] rec_words_n[0:RECORDS-1];
  reg [HFH_PAGES_W-1:0] rec_pages_n[0:RECORDS-1];
  reg rec_failed_n[0:RECORDS-1];

  // Decision queue, entry 0 oldest
  reg dq_valid_q[0:DECS-1];
  reg dq_keep_q[0:DECS-1];
  reg [HFH_HANDLE_W-1:0] dq_handle_q[0:DECS-1];

  // Gathering and page state
  reg [HFH_DATA_W-1:0] gather_q[0:2];
  reg [1:0] gather_count_q;
  reg open_q;  // low in the first cycle after a reset
  reg spare_valid_q;
  reg [HFH_PAGE_W-1:0] spare_page_q;
  reg [HFH_PAGE_W-1:0] cur_page_q;

  // ---------------------------------------------------------------------------------------
  // BEAT SIDE
  // ---------------------------------------------------------------------------------------

  wire beat_take;
  wire owner;  // record that takes the beat
  wire owner_new;
  wire records_full;
  wire word_done;
  wire [WQ_W-1:0] word_in;
  wire wq_full;
  wire wq_empty;
  wire [WQ_W-1:0] wq_head;
  wire [1:0] wq_count;
  wire wq_pop;

  assign records_full = rec_valid_q[0] & rec_ended_q[0] & rec_valid_q[1] & rec_ended_q[1];
  assign beat_ready = open_q & ~clear & ~wq_full & ~records_full;
  assign beat_take = beat_valid & ((STALL_EN == 0) | beat_ready);

  assign owner = rec_valid_q[0] & rec_ended_q[0];
  assign owner_new = ~rec_valid_q[owner];

  assign word_done = beat_take & ((gather_count_q == 2'd3) | beat_last);
  assign word_in = {
    beat_last,
    (gather_count_q == 2'd3) ? beat_data : {HFH_DATA_W{1'b0}},
    (gather_count_q == 2'd2) ? beat_data : gather_q[2],
    (gather_count_q == 2'd1) ? beat_data : gather_q[1],
    (gather_count_q == 2'd0) ? beat_data : gather_q[0]
  };

  // Two words in flops. Unlike hfh_fifo it takes a word in the first cycle after a reset,
  // because a line beat cannot wait.
  reg             wq_valid_q[0:1];
  reg  [WQ_W-1:0] wq_word_q [0:1];
  wire            wq_slot;
  wire            wq_accept;

  assign wq_full   = wq_valid_q[1];
  assign wq_empty  = ~wq_valid_q[0];
  assign wq_head   = wq_word_q[0];
  assign wq_count  = {wq_valid_q[1], wq_valid_q[0] & ~wq_valid_q[1]};
  assign wq_slot   = wq_pop ? wq_valid_q[1] : wq_valid_q[0];
  assign wq_accept = word_done & (~wq_full | wq_pop);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q        <= 1'b0;
      wq_valid_q[0] <= 1'b0;
      wq_valid_q[1] <= 1'b0;
    end else if (clear) begin
      open_q        <= 1'b0;
      wq_valid_q[0] <= 1'b0;
      wq_valid_q[1] <= 1'b0;
    end else begin
      open_q <= 1'b1;
      if (wq_pop) begin
        wq_valid_q[0] <= wq_valid_q[1];
        wq_valid_q[1] <= 1'b0;
      end
      if (wq_accept) begin
        wq_valid_q[wq_slot] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (wq_pop) begin
      wq_word_q[0] <= wq_word_q[1];
    end
    if (wq_accept) begin
      wq_word_q[wq_slot] <= word_in;
    end
  end

  always @(posedge clk) begin
    if (beat_take & ~word_done) begin
      gather_q[gather_count_q] <= beat_data;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gather_count_q <= 2'd0;
    end else if (clear) begin
      gather_count_q <= 2'd0;
    end else if (beat_take) begin
      gather_count_q <= word_done ? 2'd0 : gather_count_q + 2'd1;
    end
  end

  // ---------------------------------------------------------------------------------------
  // WRITE SIDE
  // ---------------------------------------------------------------------------------------

  wire                   writer;  // record that owns the head word
  wire                   word_last;
  wire                   need_page;
  wire                   word_drop;
  wire                   word_fail;
  wire [ HFH_PAGE_W-1:0] word_page;
  wire [HFH_WORDS_W-1:0] writer_words;

  assign writer = ~(rec_valid_q[0] & ~rec_written_q[0]);
  assign writer_words = rec_words_q[writer];
  assign word_last = wq_head[WQ_W-1];
  assign need_page = (writer_words[2:0] == 3'd0);
  assign word_fail = ~wq_empty & ~rec_failed_q[writer] & need_page & ~spare_valid_q & pool_empty;
  assign word_drop = ~wq_empty & (rec_failed_q[writer] | word_fail);
  assign mem_req = ~wq_empty & ~rec_failed_q[writer] & (~need_page | spare_valid_q);
  assign wq_pop = word_drop | (mem_req & mem_grant);

  assign word_page = need_page ? spare_page_q : cur_page_q;
  assign mem_addr = {word_page, writer_words[2:0]};
  assign mem_data = wq_head[HFH_HOLD_WORD_W-1:0];
  assign mem_new_page = need_page;
  assign link_valid = need_page & (writer_words != {HFH_WORDS_W{1'b0}});
  assign link_page = cur_page_q;

  // SPARE PAGE
  assign spare_req = ~spare_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spare_valid_q <= 1'b0;
    end else if (clear) begin
      spare_valid_q <= 1'b0;
    end else if (spare_grant) begin
      spare_valid_q <= 1'b1;
    end else if (mem_req & mem_grant & need_page) begin
      spare_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (spare_grant) begin
      spare_page_q <= spare_page;
    end
    if (mem_req & mem_grant & need_page) begin
      cur_page_q <= spare_page_q;
    end
  end

  // ---------------------------------------------------------------------------------------
  // DECISIONS
  // ---------------------------------------------------------------------------------------

  wire pair_target;
  wire pair_ok;
  wire dq_pop;
  wire dq_push;
  wire dq_slot;
  wire dec_overflow;

  assign pair_target = ~(rec_valid_q[0] & ~rec_decided_q[0]);
  assign pair_ok = dq_valid_q[0] & rec_valid_q[pair_target] & ~rec_decided_q[pair_target];
  assign dq_pop = pair_ok;
  assign dq_push = dec_valid;
  assign dq_slot = dq_pop ? dq_valid_q[1] : dq_valid_q[0];
  assign dec_overflow = dec_valid & dq_valid_q[1] & ~dq_pop;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dq_valid_q[0] <= 1'b0;
      dq_valid_q[1] <= 1'b0;
    end else if (clear) begin
      dq_valid_q[0] <= 1'b0;
      dq_valid_q[1] <= 1'b0;
    end else begin
      if (dq_pop) begin
        dq_valid_q[0] <= dq_valid_q[1];
        dq_valid_q[1] <= 1'b0;
      end
      if (dq_push & ~dec_overflow) begin
        dq_valid_q[dq_slot] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (dq_pop) begin
      dq_keep_q[0]   <= dq_keep_q[1];
      dq_handle_q[0] <= dq_handle_q[1];
    end
    if (dq_push & ~dec_overflow) begin
      dq_keep_q[dq_slot]   <= dec_keep;
      dq_handle_q[dq_slot] <= dec_handle;
    end
  end

  // ---------------------------------------------------------------------------------------
  // RECORD UPDATE
  // ---------------------------------------------------------------------------------------

  wire shift;

  assign fin_req = rec_valid_q[0] & rec_decided_q[0] & rec_ended_q[0] & rec_written_q[0];
  assign shift   = fin_req & fin_grant;

  integer i;
  always @* begin
    for (i = 0; i < RECORDS; i = i + 1) begin
      rec_valid_n[i]     = rec_valid_q[i];
      rec_decided_n[i]   = rec_decided_q[i];
      rec_keep_n[i]      = rec_keep_q[i];
      rec_handle_n[i]    = rec_handle_q[i];
      rec_free_n[i]      = rec_free_q[i];
      rec_ended_n[i]     = rec_ended_q[i];
      rec_written_n[i]   = rec_written_q[i];
      rec_beats_n[i]     = rec_beats_q[i];
      rec_last_keep_n[i] = rec_last_keep_q[i];
      rec_head_v_n[i]    = rec_head_v_q[i];
      rec_head_n[i]      = rec_head_q[i];
      rec_words_n[i]     = rec_words_q[i];
      rec_pages_n[i]     = rec_pages_q[i];
      rec_failed_n[i]    = rec_failed_q[i];
    end

    // First beat opens a record
    if (beat_take & owner_new) begin
      rec_valid_n[owner]   = 1'b1;
      rec_decided_n[owner] = 1'b0;
      rec_keep_n[owner]    = 1'b0;
      rec_free_n[owner]    = 1'b0;
      rec_ended_n[owner]   = 1'b0;
      rec_written_n[owner] = 1'b0;
      rec_beats_n[owner]   = {HFH_BEATS_W{1'b0}};
      rec_head_v_n[owner]  = 1'b0;
      rec_words_n[owner]   = {HFH_WORDS_W{1'b0}};
      rec_pages_n[owner]   = {HFH_PAGES_W{1'b0}};
      rec_failed_n[owner]  = 1'b0;
    end

    // Beat count and last keep
    if (beat_take) begin
      if (rec_beats_n[owner] != {HFH_BEATS_W{1'b1}}) begin
        rec_beats_n[owner] = rec_beats_n[owner] + 1'b1;
      end
      if (beat_last) begin
        rec_ended_n[owner]     = 1'b1;
        rec_last_keep_n[owner] = beat_keep;
      end
    end

    // Head word written or dropped
    if (mem_req & mem_grant) begin
      rec_words_n[writer] = rec_words_q[writer] + 1'b1;
      if (need_page) begin
        rec_pages_n[writer] = rec_pages_q[writer] + 1'b1;
      end
      if (writer_words == {HFH_WORDS_W{1'b0}}) begin
        rec_head_v_n[writer] = 1'b1;
        rec_head_n[writer]   = spare_page_q;
      end
    end
    if (word_fail) begin
      rec_failed_n[writer] = 1'b1;
    end
    if (wq_pop & word_last) begin
      rec_written_n[writer] = 1'b1;
    end

    // Decision
    if (pair_ok) begin
      rec_decided_n[pair_target] = 1'b1;
      rec_keep_n[pair_target]    = dq_keep_q[0];
      rec_handle_n[pair_target]  = dq_handle_q[0];
    end

    // Free requested while writing
    for (i = 0; i < RECORDS; i = i + 1) begin
      if (free_set & rec_valid_q[i] & rec_decided_q[i] & rec_keep_q[i] &
          (rec_handle_q[i] == free_handle)) begin
        rec_free_n[i] = 1'b1;
      end
    end
  end

  integer n;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (n = 0; n < RECORDS; n = n + 1) begin
        rec_valid_q[n]   <= 1'b0;
        rec_decided_q[n] <= 1'b0;
        rec_keep_q[n]    <= 1'b0;
        rec_free_q[n]    <= 1'b0;
        rec_ended_q[n]   <= 1'b0;
        rec_written_q[n] <= 1'b0;
        rec_beats_q[n]   <= {HFH_BEATS_W{1'b0}};
        rec_head_v_q[n]  <= 1'b0;
        rec_words_q[n]   <= {HFH_WORDS_W{1'b0}};
        rec_pages_q[n]   <= {HFH_PAGES_W{1'b0}};
        rec_failed_q[n]  <= 1'b0;
      end
    end else if (clear) begin
      for (n = 0; n < RECORDS; n = n + 1) begin
        rec_valid_q[n]   <= 1'b0;
        rec_decided_q[n] <= 1'b0;
        rec_keep_q[n]    <= 1'b0;
        rec_free_q[n]    <= 1'b0;
        rec_ended_q[n]   <= 1'b0;
        rec_written_q[n] <= 1'b0;
        rec_beats_q[n]   <= {HFH_BEATS_W{1'b0}};
        rec_head_v_q[n]  <= 1'b0;
        rec_words_q[n]   <= {HFH_WORDS_W{1'b0}};
        rec_pages_q[n]   <= {HFH_PAGES_W{1'b0}};
        rec_failed_q[n]  <= 1'b0;
      end
    end else if (shift) begin
      rec_valid_q[0]   <= rec_valid_n[1];
      rec_decided_q[0] <= rec_decided_n[1];
      rec_keep_q[0]    <= rec_keep_n[1];
      rec_free_q[0]    <= rec_free_n[1];
      rec_ended_q[0]   <= rec_ended_n[1];
      rec_written_q[0] <= rec_written_n[1];
      rec_beats_q[0]   <= rec_beats_n[1];
      rec_head_v_q[0]  <= rec_head_v_n[1];
      rec_words_q[0]   <= rec_words_n[1];
      rec_pages_q[0]   <= rec_pages_n[1];
      rec_failed_q[0]  <= rec_failed_n[1];
      rec_valid_q[1]   <= 1'b0;
      rec_decided_q[1] <= 1'b0;
      rec_keep_q[1]    <= 1'b0;
      rec_free_q[1]    <= 1'b0;
      rec_ended_q[1]   <= 1'b0;
      rec_written_q[1] <= 1'b0;
      rec_beats_q[1]   <= {HFH_BEATS_W{1'b0}};
      rec_head_v_q[1]  <= 1'b0;
      rec_words_q[1]   <= {HFH_WORDS_W{1'b0}};
      rec_pages_q[1]   <= {HFH_PAGES_W{1'b0}};
      rec_failed_q[1]  <= 1'b0;
    end else begin
      for (n = 0; n < RECORDS; n = n + 1) begin
        rec_valid_q[n]   <= rec_valid_n[n];
        rec_decided_q[n] <= rec_decided_n[n];
        rec_keep_q[n]    <= rec_keep_n[n];
        rec_free_q[n]    <= rec_free_n[n];
        rec_ended_q[n]   <= rec_ended_n[n];
        rec_written_q[n] <= rec_written_n[n];
        rec_beats_q[n]   <= rec_beats_n[n];
        rec_head_v_q[n]  <= rec_head_v_n[n];
        rec_words_q[n]   <= rec_words_n[n];
        rec_pages_q[n]   <= rec_pages_n[n];
        rec_failed_q[n]  <= rec_failed_n[n];
      end
    end
  end

  // Data fields without reset
  integer d;
  always @(posedge clk) begin
    if (shift) begin
      rec_handle_q[0]    <= rec_handle_n[1];
      rec_last_keep_q[0] <= rec_last_keep_n[1];
      rec_head_q[0]      <= rec_head_n[1];
    end else begin
      for (d = 0; d < RECORDS; d = d + 1) begin
        rec_handle_q[d]    <= rec_handle_n[d];
        rec_last_keep_q[d] <= rec_last_keep_n[d];
        rec_head_q[d]      <= rec_head_n[d];
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // FINISH
  // ---------------------------------------------------------------------------------------

  assign fin_handle    = rec_handle_q[0];
  assign fin_keep      = rec_keep_q[0];
  assign fin_free      = rec_free_q[0];
  assign fin_head      = rec_head_q[0];
  assign fin_pages     = rec_pages_q[0];
  assign fin_beats     = rec_beats_q[0];
  assign fin_last_keep = rec_last_keep_q[0];
  assign fin_failed    = rec_failed_q[0];

  // ---------------------------------------------------------------------------------------
  // QUERIES
  // ---------------------------------------------------------------------------------------

  // A bound record answers with its write progress, a queued decision only with a hit.
  integer q;
  integer r;
  reg [HFH_HANDLE_W-1:0] handle;
  always @* begin
    query_bound      = {QUERIES{1'b0}};
    query_queued     = {QUERIES{1'b0}};
    query_head_valid = {QUERIES{1'b0}};
    query_head       = {(QUERIES * HFH_PAGE_W) {1'b0}};
    query_words      = {(QUERIES * HFH_WORDS_W) {1'b0}};
    query_final      = {QUERIES{1'b0}};
    query_beats      = {(QUERIES * HFH_BEATS_W) {1'b0}};
    query_last_keep  = {(QUERIES * HFH_KEEP_W) {1'b0}};
    query_failed     = {QUERIES{1'b0}};
    for (q = 0; q < QUERIES; q = q + 1) begin
      handle = query_handle[q*HFH_HANDLE_W+:HFH_HANDLE_W];
      for (r = 0; r < DECS; r = r + 1) begin
        if (dq_valid_q[r] & dq_keep_q[r] & (dq_handle_q[r] == handle)) begin
          query_queued[q] = 1'b1;
        end
      end
      for (r = 0; r < RECORDS; r = r + 1) begin
        if (rec_valid_q[r] & rec_decided_q[r] & rec_keep_q[r] & (rec_handle_q[r] == handle)) begin
          query_bound[q] = 1'b1;
          query_head_valid[q] = rec_head_v_q[r];
          query_head[q*HFH_PAGE_W+:HFH_PAGE_W] = rec_head_q[r];
          query_words[q*HFH_WORDS_W+:HFH_WORDS_W] = rec_words_q[r];
          query_final[q] = rec_ended_q[r] & rec_written_q[r];
          query_beats[q*HFH_BEATS_W+:HFH_BEATS_W] = rec_beats_q[r];
          query_last_keep[q*HFH_KEEP_W+:HFH_KEEP_W] = rec_last_keep_q[r];
          query_failed[q] = rec_failed_q[r];
        end
      end
    end
  end

  assign overflow = ((STALL_EN == 0) & beat_valid & records_full) | (word_done & ~wq_accept) |
      dec_overflow;

  wire unused_gather = beat_first ^ (^wq_count);

endmodule
