// Page free list, spare page refill, link table and the freer that walks returned chains.

module hfh_hold_store_pages (
    clk,
    rst_n,
    clear,
    spare_req,
    spare_grant,
    spare_page,
    pool_empty,
    page_used,
    link_we,
    link_waddr,
    link_wdata,
    rd_link_req,
    rd_link_page,
    rd_link_done,
    rd_link_next,
    job_a_push,
    job_a_head,
    job_a_pages,
    job_a_full,
    job_b_push,
    job_b_head,
    job_b_pages,
    job_b_full,
    row_page_valid,
    row_page_ready,
    row_page,
    free_push,
    free_page,
    free_pages,
    hold_free_words
);

  `include "hfh_defs.vh"
  `include "hfh_hold_store_defs.vh"

  parameter integer WRITERS = 6;

  input wire clk;
  input wire rst_n;
  input wire clear;

  input wire [WRITERS-1:0] spare_req;
  output reg [WRITERS-1:0] spare_grant;
  output wire [HFH_PAGE_W-1:0] spare_page;
  output wire pool_empty;
  input wire page_used;

  input wire link_we;
  input wire [HFH_PAGE_W-1:0] link_waddr;
  input wire [HFH_PAGE_W-1:0] link_wdata;

  input wire rd_link_req;
  input wire [HFH_PAGE_W-1:0] rd_link_page;
  output wire rd_link_done;
  output wire [HFH_PAGE_W-1:0] rd_link_next;

  input wire job_a_push;
  input wire [HFH_PAGE_W-1:0] job_a_head;
  input wire [HFH_PAGES_W-1:0] job_a_pages;
  output wire job_a_full;
  input wire job_b_push;
  input wire [HFH_PAGE_W-1:0] job_b_head;
  input wire [HFH_PAGES_W-1:0] job_b_pages;
  output wire job_b_full;

  input wire row_page_valid;
  output wire row_page_ready;
  input wire [HFH_PAGE_W-1:0] row_page;

  output wire free_push;  // a page returns to the free list
  output wire [HFH_PAGE_W-1:0] free_page;
  output wire [HFH_PAGE_COUNT_W-1:0] free_pages;
  output wire [HFH_HOLD_FREE_W-1:0] hold_free_words;

  localparam integer JOB_W = HFH_PAGE_W + HFH_PAGES_W;
  localparam [HFH_PAGE_COUNT_W-1:0] ALL_PAGES = HFH_PAGES;

  // ---------------------------------------------------------------------------------------
  // FREE FIFO
  // ---------------------------------------------------------------------------------------

  reg  [      HFH_PAGE_W-1:0] fifo_wr_q;
  reg  [      HFH_PAGE_W-1:0] fifo_rd_q;
  reg  [HFH_PAGE_COUNT_W-1:0] fifo_count_q;
  reg  [HFH_PAGE_COUNT_W-1:0] fresh_q;  // pages below it were handed out since reset
  reg                         pool_valid_q;
  reg  [      HFH_PAGE_W-1:0] pool_page_q;
  reg                         reload_q;  // free FIFO read in flight
  reg  [HFH_PAGE_COUNT_W-1:0] free_pages_q;

  wire                        pool_take;
  wire                        pool_open;
  wire                        take_fresh;
  wire                        take_fifo;
  wire [      HFH_PAGE_W-1:0] fifo_rdata;

  assign pool_take = |spare_grant;
  assign pool_open = (~pool_valid_q | pool_take) & ~reload_q;
  assign take_fresh = pool_open & (fresh_q != ALL_PAGES);
  assign take_fifo = pool_open & ~take_fresh & (fifo_count_q != {HFH_PAGE_COUNT_W{1'b0}});
  assign pool_empty = ~pool_valid_q & ~reload_q & (fresh_q == ALL_PAGES) &
      (fifo_count_q == {HFH_PAGE_COUNT_W{1'b0}});

  hfh_ram_1r1w #(
      .WIDTH (HFH_PAGE_W),
      .DEPTH (HFH_PAGES),
      .ADDR_W(HFH_PAGE_W)
  ) u_free_fifo (
      .clk  (clk),
      .we   (free_push),
      .waddr(fifo_wr_q),
      .wdata(free_page),
      .re   (take_fifo),
      .raddr(fifo_rd_q),
      .rdata(fifo_rdata)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_wr_q    <= {HFH_PAGE_W{1'b0}};
      fifo_rd_q    <= {HFH_PAGE_W{1'b0}};
      fifo_count_q <= {HFH_PAGE_COUNT_W{1'b0}};
      fresh_q      <= {HFH_PAGE_COUNT_W{1'b0}};
      pool_valid_q <= 1'b0;
      reload_q     <= 1'b0;
      free_pages_q <= ALL_PAGES;
    end else if (clear) begin
      fifo_wr_q    <= {HFH_PAGE_W{1'b0}};
      fifo_rd_q    <= {HFH_PAGE_W{1'b0}};
      fifo_count_q <= {HFH_PAGE_COUNT_W{1'b0}};
      fresh_q      <= {HFH_PAGE_COUNT_W{1'b0}};
      pool_valid_q <= 1'b0;
      reload_q     <= 1'b0;
      free_pages_q <= ALL_PAGES;
    end else begin
      if (free_push) begin
        fifo_wr_q <= fifo_wr_q + 1'b1;
      end
      if (take_fifo) begin
        fifo_rd_q <= fifo_rd_q + 1'b1;
      end
      fifo_count_q <= fifo_count_q + {{(HFH_PAGE_COUNT_W - 1) {1'b0}}, free_push} -
          {{(HFH_PAGE_COUNT_W - 1) {1'b0}}, take_fifo};
      if (take_fresh) begin
        fresh_q <= fresh_q + 1'b1;
      end
      reload_q <= take_fifo;
      if (take_fresh | reload_q) begin
        pool_valid_q <= 1'b1;
      end else if (pool_take) begin
        pool_valid_q <= 1'b0;
      end
      free_pages_q <= free_pages_q + {{(HFH_PAGE_COUNT_W - 1) {1'b0}}, free_push} -
          {{(HFH_PAGE_COUNT_W - 1) {1'b0}}, page_used};
    end
  end

  // The FIFO read data is captured here before any use.
  always @(posedge clk) begin
    if (take_fresh) begin
      pool_page_q <= fresh_q[HFH_PAGE_W-1:0];
    end else if (reload_q) begin
      pool_page_q <= fifo_rdata;
    end
  end

  assign free_pages = free_pages_q;
  assign hold_free_words = {free_pages_q, 3'b000};

  // SPARE REFILL
  // Fixed order: the line gatherers come first and never ask more than once per page.
  integer w;
  reg granted;
  always @* begin
    spare_grant = {WRITERS{1'b0}};
    granted = 1'b0;
    for (w = 0; w < WRITERS; w = w + 1) begin
      if (pool_valid_q & spare_req[w] & ~granted) begin
        spare_grant[w] = 1'b1;
        granted = 1'b1;
      end
    end
  end

  assign spare_page = pool_page_q;

  // Walker of the freer
  reg                    walk_q;
  reg                    walk_wait_q;
  reg  [ HFH_PAGE_W-1:0] walk_page_q;
  reg  [HFH_PAGES_W-1:0] walk_left_q;

  // ---------------------------------------------------------------------------------------
  // LINK TABLE
  // ---------------------------------------------------------------------------------------

  wire                   walk_link_re;
  wire                   link_re;
  wire [ HFH_PAGE_W-1:0] link_raddr;
  wire [ HFH_PAGE_W-1:0] link_rdata;
  reg                    rd_link_wait_q;
  reg                    rd_link_done_q;
  reg  [ HFH_PAGE_W-1:0] rd_link_next_q;

  assign link_re = rd_link_req | walk_link_re;
  assign link_raddr = rd_link_req ? rd_link_page : walk_page_q;

  hfh_ram_1r1w #(
      .WIDTH (HFH_PAGE_W),
      .DEPTH (HFH_PAGES),
      .ADDR_W(HFH_PAGE_W)
  ) u_links (
      .clk  (clk),
      .we   (link_we),
      .waddr(link_waddr),
      .wdata(link_wdata),
      .re   (link_re),
      .raddr(link_raddr),
      .rdata(link_rdata)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_link_wait_q <= 1'b0;
      rd_link_done_q <= 1'b0;
    end else if (clear) begin
      rd_link_wait_q <= 1'b0;
      rd_link_done_q <= 1'b0;
    end else begin
      rd_link_wait_q <= rd_link_req;
      rd_link_done_q <= rd_link_wait_q;
    end
  end

  always @(posedge clk) begin
    if (rd_link_wait_q) begin
      rd_link_next_q <= link_rdata;
    end
  end

  assign rd_link_done = rd_link_done_q;
  assign rd_link_next = rd_link_next_q;

  // ---------------------------------------------------------------------------------------
  // FREER
  // ---------------------------------------------------------------------------------------

  // Jobs of queue A (finished packets) go first. A chain is walked one page every two
  // cycles, because each link read is registered before it addresses the next one.
  wire             job_a_empty;
  wire             job_b_empty;
  wire [JOB_W-1:0] job_a_head_word;
  wire [JOB_W-1:0] job_b_head_word;
  wire [      2:0] job_a_count;
  wire [      2:0] job_b_count;
  wire             job_load;
  wire             job_a_pop;
  wire             job_b_pop;
  wire [JOB_W-1:0] job_word;
  wire             walk_step;
  wire             walk_more;

  hfh_fifo #(
      .WIDTH(JOB_W),
      .DEPTH(4)
  ) u_jobs_a (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .push     (job_a_push),
      .push_data({job_a_pages, job_a_head}),
      .full     (job_a_full),
      .pop      (job_a_pop),
      .pop_data (job_a_head_word),
      .empty    (job_a_empty),
      .count    (job_a_count)
  );

  hfh_fifo #(
      .WIDTH(JOB_W),
      .DEPTH(4)
  ) u_jobs_b (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .push     (job_b_push),
      .push_data({job_b_pages, job_b_head}),
      .full     (job_b_full),
      .pop      (job_b_pop),
      .pop_data (job_b_head_word),
      .empty    (job_b_empty),
      .count    (job_b_count)
  );

  assign job_load = ~walk_q & (~job_a_empty | ~job_b_empty);
  assign job_a_pop = job_load & ~job_a_empty;
  assign job_b_pop = job_load & job_a_empty;
  assign job_word = job_a_empty ? job_b_head_word : job_a_head_word;

  assign walk_more = (walk_left_q != {{(HFH_PAGES_W - 1) {1'b0}}, 1'b1});
  assign walk_step = walk_q & ~walk_wait_q & ~(walk_more & rd_link_req);
  assign walk_link_re = walk_step & walk_more;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_q      <= 1'b0;
      walk_wait_q <= 1'b0;
      walk_left_q <= {HFH_PAGES_W{1'b0}};
    end else if (clear) begin
      walk_q      <= 1'b0;
      walk_wait_q <= 1'b0;
      walk_left_q <= {HFH_PAGES_W{1'b0}};
    end else if (job_load) begin
      walk_q      <= (job_word[JOB_W-1:HFH_PAGE_W] != {HFH_PAGES_W{1'b0}});
      walk_wait_q <= 1'b0;
      walk_left_q <= job_word[JOB_W-1:HFH_PAGE_W];
    end else if (walk_step) begin
      walk_q      <= walk_more;
      walk_wait_q <= walk_more;
      walk_left_q <= walk_left_q - 1'b1;
    end else if (walk_wait_q) begin
      walk_wait_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (job_load) begin
      walk_page_q <= job_word[HFH_PAGE_W-1:0];
    end else if (walk_wait_q) begin
      walk_page_q <= link_rdata;
    end
  end

  // Row pages fill the cycles in which the walker pushes nothing.
  assign row_page_ready = ~walk_step;
  assign free_push = walk_step | row_page_valid;
  assign free_page = walk_step ? walk_page_q : row_page;

  wire unused_pages = (^job_a_count) ^ (^job_b_count);

endmodule
