// Suspect rows: row writer, page table of the 64 rows, row frees and reads by word.

module hfh_hold_store_sus (
    clk,
    rst_n,
    clear,
    sus_wr_valid,
    sus_wr_ready,
    sus_wr_row,
    sus_wr_data,
    sus_wr_last,
    sus_done_valid,
    sus_done_row,
    sus_done_ok,
    sus_free_valid,
    sus_free_row,
    sus_rd_valid,
    sus_rd_ready,
    sus_rd_row,
    sus_rd_word,
    sus_rsp_valid,
    sus_rsp_data,
    pool_empty,
    spare_req,
    spare_grant,
    spare_page,
    wr_mem_req,
    wr_mem_grant,
    wr_mem_addr,
    wr_mem_data,
    wr_mem_new_page,
    rd_mem_req,
    rd_mem_grant,
    rd_mem_addr,
    mem_rdata,
    row_page_valid,
    row_page_ready,
    row_page
);

  `include "hfh_defs.vh"
  `include "hfh_hold_store_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire clear;

  input wire sus_wr_valid;
  output wire sus_wr_ready;
  input wire [HFH_SUS_ROW_W-1:0] sus_wr_row;
  input wire [HFH_DATA_W-1:0] sus_wr_data;
  input wire sus_wr_last;

  output wire sus_done_valid;
  output wire [HFH_SUS_ROW_W-1:0] sus_done_row;
  output wire sus_done_ok;

  input wire sus_free_valid;
  input wire [HFH_SUS_ROW_W-1:0] sus_free_row;

  input wire sus_rd_valid;
  output wire sus_rd_ready;
  input wire [HFH_SUS_ROW_W-1:0] sus_rd_row;
  input wire [HFH_SUS_WORD_IDX_W-1:0] sus_rd_word;

  output wire sus_rsp_valid;
  output wire [HFH_HOLD_WORD_W-1:0] sus_rsp_data;

  input wire pool_empty;
  output wire spare_req;
  input wire spare_grant;
  input wire [HFH_PAGE_W-1:0] spare_page;

  output wire wr_mem_req;
  input wire wr_mem_grant;
  output wire [HFH_HOLD_WADDR_W-1:0] wr_mem_addr;
  output wire [HFH_HOLD_WORD_W-1:0] wr_mem_data;
  output wire wr_mem_new_page;

  output wire rd_mem_req;
  input wire rd_mem_grant;
  output wire [HFH_HOLD_WADDR_W-1:0] rd_mem_addr;
  input wire [HFH_HOLD_WORD_W-1:0] mem_rdata;

  output wire row_page_valid;
  input wire row_page_ready;
  output wire [HFH_PAGE_W-1:0] row_page;

  localparam integer ROWS = HFH_SUS_ROWS;
  localparam integer WQ_W = HFH_SUS_ROW_W + 1 + HFH_HOLD_WORD_W;  // {row, last, word}
  localparam integer RQ_W = HFH_SUS_ROW_W + HFH_SUS_WORD_IDX_W;
  localparam integer SLOT_W = 9;  // row times pages per row

  // ---------------------------------------------------------------------------------------
  // ROW TABLE
  // ---------------------------------------------------------------------------------------

  reg [HFH_PAGE_W-1:0] row_pages_q[0:ROWS*HFH_ROW_PAGES-1];
  reg [HFH_PAGES_W-1:0] row_count_q[0:ROWS-1];  // pages taken by the row
  reg [ROWS-1:0] row_valid_q;  // stored and readable
  reg [ROWS-1:0] row_free_q;  // pages waiting to be returned

  function [SLOT_W-1:0] slot;
    input [HFH_SUS_ROW_W-1:0] row;
    input [2:0] index;
    begin
      slot = {1'b0, row, 2'b00} + {2'b00, row, 1'b0} + {6'd0, index};
    end
  endfunction

  // ---------------------------------------------------------------------------------------
  // ROW WRITER
  // ---------------------------------------------------------------------------------------

  reg  [   HFH_DATA_W-1:0] gather_q                                               [0:2];
  reg  [              1:0] gather_count_q;
  reg                      wr_active_q;  // a row has words in the memory or queue
  reg  [HFH_SUS_ROW_W-1:0] wr_row_q;
  reg  [  HFH_WORDS_W-1:0] wr_word_q;
  reg                      wr_failed_q;
  reg                      spare_valid_q;
  reg  [   HFH_PAGE_W-1:0] spare_page_q;
  reg  [   HFH_PAGE_W-1:0] cur_page_q;
  reg                      done_valid_q;
  reg  [HFH_SUS_ROW_W-1:0] done_row_q;
  reg                      done_ok_q;

  wire                     beat_take;
  wire                     word_done;
  wire [         WQ_W-1:0] word_in;
  wire                     wq_full;
  wire                     wq_empty;
  wire [         WQ_W-1:0] wq_head;
  wire [              1:0] wq_count;
  wire                     wq_pop;
  wire [HFH_SUS_ROW_W-1:0] head_row;
  wire                     head_last;
  wire [  HFH_WORDS_W-1:0] head_word;
  wire                     need_page;
  wire                     word_fail;
  wire                     word_drop;
  wire                     head_failed;
  wire                     word_write;
  wire                     row_blocked;

  assign sus_wr_ready = ~wq_full & ~clear;
  assign beat_take = sus_wr_valid & sus_wr_ready;
  assign word_done = beat_take & ((gather_count_q == 2'd3) | sus_wr_last);
  assign word_in = {
    sus_wr_row,
    sus_wr_last,
    (gather_count_q == 2'd3) ? sus_wr_data : {HFH_DATA_W{1'b0}},
    (gather_count_q == 2'd2) ? sus_wr_data : gather_q[2],
    (gather_count_q == 2'd1) ? sus_wr_data : gather_q[1],
    (gather_count_q == 2'd0) ? sus_wr_data : gather_q[0]
  };

  hfh_fifo #(
      .WIDTH(WQ_W),
      .DEPTH(2)
  ) u_words (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .push     (word_done),
      .push_data(word_in),
      .full     (wq_full),
      .pop      (wq_pop),
      .pop_data (wq_head),
      .empty    (wq_empty),
      .count    (wq_count)
  );

  always @(posedge clk) begin
    if (beat_take & ~word_done) begin
      gather_q[gather_count_q] <= sus_wr_data;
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

  // WORD WRITES
  // The write side starts a row at its first word, so the row of the head word is taken
  // from the queue entry.
  assign head_row = wq_head[WQ_W-1-:HFH_SUS_ROW_W];
  assign head_last = wq_head[HFH_HOLD_WORD_W];
  assign head_word = wr_active_q ? wr_word_q : {HFH_WORDS_W{1'b0}};
  assign head_failed = wr_active_q & wr_failed_q;
  assign need_page = (head_word[2:0] == 3'd0);

  // A row waits at its first word until a free of its earlier pages is done.
  assign row_blocked = ~wr_active_q & row_free_q[head_row];
  assign word_fail = ~wq_empty & ~row_blocked & ~head_failed & need_page & ~spare_valid_q &
      pool_empty;
  assign word_drop = ~wq_empty & (head_failed | word_fail);
  assign wr_mem_req = ~wq_empty & ~row_blocked & ~head_failed & (~need_page | spare_valid_q);
  assign word_write = wr_mem_req & wr_mem_grant;
  assign wq_pop = word_drop | word_write;

  assign wr_mem_addr = {need_page ? spare_page_q : cur_page_q, head_word[2:0]};
  assign wr_mem_data = wq_head[HFH_HOLD_WORD_W-1:0];
  assign wr_mem_new_page = need_page;
  assign spare_req = ~spare_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_active_q   <= 1'b0;
      wr_word_q     <= {HFH_WORDS_W{1'b0}};
      wr_failed_q   <= 1'b0;
      spare_valid_q <= 1'b0;
      done_valid_q  <= 1'b0;
      done_ok_q     <= 1'b0;
    end else if (clear) begin
      wr_active_q   <= 1'b0;
      wr_word_q     <= {HFH_WORDS_W{1'b0}};
      wr_failed_q   <= 1'b0;
      spare_valid_q <= 1'b0;
      done_valid_q  <= 1'b0;
      done_ok_q     <= 1'b0;
    end else begin
      if (spare_grant) begin
        spare_valid_q <= 1'b1;
      end else if (word_write & need_page) begin
        spare_valid_q <= 1'b0;
      end

      if (wq_pop) begin
        wr_active_q <= ~head_last;
        wr_word_q   <= head_last ? {HFH_WORDS_W{1'b0}} : head_word + 1'b1;
        wr_failed_q <= ~head_last & (head_failed | word_fail);
      end

      done_valid_q <= wq_pop & head_last;
      done_ok_q    <= ~(head_failed | word_fail);
    end
  end

  always @(posedge clk) begin
    if (spare_grant) begin
      spare_page_q <= spare_page;
    end
    if (word_write & need_page) begin
      cur_page_q <= spare_page_q;
    end
    if (wq_pop) begin
      wr_row_q <= head_row;
    end
    if (wq_pop & head_last) begin
      done_row_q <= head_row;
    end
  end

  assign sus_done_valid = done_valid_q;
  assign sus_done_row = done_row_q;
  assign sus_done_ok = done_ok_q;

  // ---------------------------------------------------------------------------------------
  // ROW STATE
  // ---------------------------------------------------------------------------------------

  reg                      freeing_q;
  reg  [HFH_SUS_ROW_W-1:0] freeing_row_q;
  reg  [              2:0] freeing_index_q;

  wire [         ROWS-1:0] free_candidates;
  reg                      free_found;
  reg  [HFH_SUS_ROW_W-1:0] free_pick;
  wire                     free_start;
  wire                     free_step;
  wire                     free_end;
  wire [  HFH_PAGES_W-1:0] freeing_count;

  // Lowest waiting row that is not being written
  assign free_candidates = row_free_q & ~({{(ROWS - 1) {1'b0}}, wr_active_q} << wr_row_q);

  // Two levels of 8: the lowest group with a candidate, then the lowest row in it.
  integer k;
  reg [7:0] group_any;
  reg [2:0] group_pick;
  reg [7:0] group_rows;
  reg [2:0] row_pick;
  always @* begin
    for (k = 0; k < 8; k = k + 1) begin
      group_any[k] = |free_candidates[k*8+:8];
    end
    group_pick = 3'd0;
    for (k = 7; k >= 0; k = k - 1) begin
      if (group_any[k]) begin
        group_pick = k[2:0];
      end
    end
    group_rows = free_candidates[group_pick*8+:8];
    row_pick   = 3'd0;
    for (k = 7; k >= 0; k = k - 1) begin
      if (group_rows[k]) begin
        row_pick = k[2:0];
      end
    end
    free_found = |group_any;
    free_pick  = {group_pick, row_pick};
  end

  assign freeing_count = row_count_q[freeing_row_q];
  assign free_start = ~freeing_q & free_found;
  assign row_page_valid = freeing_q & (freeing_count != {HFH_PAGES_W{1'b0}});
  assign row_page = row_pages_q[slot(freeing_row_q, freeing_index_q)];
  assign free_step = row_page_valid & row_page_ready;
  assign free_end = freeing_q & ((freeing_count == {HFH_PAGES_W{1'b0}}) |
      (free_step & ({1'b0, freeing_index_q} == freeing_count - 1'b1)));

  integer n;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freeing_q       <= 1'b0;
      freeing_row_q   <= {HFH_SUS_ROW_W{1'b0}};
      freeing_index_q <= 3'd0;
      row_valid_q     <= {ROWS{1'b0}};
      row_free_q      <= {ROWS{1'b0}};
      for (n = 0; n < ROWS; n = n + 1) begin
        row_count_q[n] <= {HFH_PAGES_W{1'b0}};
      end
    end else if (clear) begin
      freeing_q       <= 1'b0;
      freeing_row_q   <= {HFH_SUS_ROW_W{1'b0}};
      freeing_index_q <= 3'd0;
      row_valid_q     <= {ROWS{1'b0}};
      row_free_q      <= {ROWS{1'b0}};
      for (n = 0; n < ROWS; n = n + 1) begin
        row_count_q[n] <= {HFH_PAGES_W{1'b0}};
      end
    end else begin
      // Freer
      if (free_start) begin
        freeing_q              <= 1'b1;
        freeing_row_q          <= free_pick;
        freeing_index_q        <= 3'd0;
        row_valid_q[free_pick] <= 1'b0;
      end else if (free_end) begin
        freeing_q <= 1'b0;
        row_free_q[freeing_row_q] <= 1'b0;
        row_count_q[freeing_row_q] <= {HFH_PAGES_W{1'b0}};
      end else if (free_step) begin
        freeing_index_q <= freeing_index_q + 3'd1;
      end

      // Writer
      if (wq_pop & ~wr_active_q) begin
        row_count_q[head_row] <= {{(HFH_PAGES_W - 1) {1'b0}}, word_write};
      end else if (word_write & need_page) begin
        row_count_q[head_row] <= row_count_q[head_row] + 1'b1;
      end
      if (wq_pop & head_last) begin
        if (head_failed | word_fail) begin
          row_free_q[head_row] <= 1'b1;
        end else begin
          row_valid_q[head_row] <= 1'b1;
        end
      end

      if (sus_free_valid) begin
        row_free_q[sus_free_row] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (word_write & need_page) begin
      row_pages_q[slot(head_row, head_word[5:3])] <= spare_page_q;
    end
  end

  // ---------------------------------------------------------------------------------------
  // READS
  // ---------------------------------------------------------------------------------------

  wire                          rq_full;
  wire                          rq_empty;
  wire [              RQ_W-1:0] rq_head;
  wire [                   1:0] rq_count;
  wire [     HFH_SUS_ROW_W-1:0] rq_row;
  wire [HFH_SUS_WORD_IDX_W-1:0] rq_word;
  reg                           rsp_wait_q;
  reg                           rsp_valid_q;
  reg  [   HFH_HOLD_WORD_W-1:0] rsp_data_q;

  assign sus_rd_ready = ~rq_full & ~clear;

  hfh_fifo #(
      .WIDTH(RQ_W),
      .DEPTH(2)
  ) u_reads (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .push     (sus_rd_valid & sus_rd_ready),
      .push_data({sus_rd_row, sus_rd_word}),
      .full     (rq_full),
      .pop      (rd_mem_req & rd_mem_grant),
      .pop_data (rq_head),
      .empty    (rq_empty),
      .count    (rq_count)
  );

  assign {rq_row, rq_word} = rq_head;
  assign rd_mem_req = ~rq_empty;
  assign rd_mem_addr = {row_pages_q[slot(rq_row, rq_word[5:3])], rq_word[2:0]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_wait_q  <= 1'b0;
      rsp_valid_q <= 1'b0;
    end else if (clear) begin
      rsp_wait_q  <= 1'b0;
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_wait_q  <= rd_mem_req & rd_mem_grant;
      rsp_valid_q <= rsp_wait_q;
    end
  end

  always @(posedge clk) begin
    if (rsp_wait_q) begin
      rsp_data_q <= mem_rdata;
    end
  end

  assign sus_rsp_valid = rsp_valid_q;
  assign sus_rsp_data  = rsp_data_q;

  wire unused_sus = (^wq_count) ^ (^rq_count) ^ (^row_valid_q);

endmodule
