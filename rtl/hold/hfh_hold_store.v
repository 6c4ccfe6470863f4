// Hold store: paged packet memory with write gatherers, a release reader and suspect rows.

module hfh_hold_store (
    clk,
    rst_n,
    clear,
    src_beat_valid,
    src_beat_data,
    src_beat_keep,
    src_beat_first,
    src_beat_last,
    fix_beat_ready,
    src_dec_valid,
    src_dec_keep,
    src_dec_handle,
    st_done_valid,
    st_done_handle,
    st_done_ok,
    st_done_beats,
    st_free_valid,
    st_free_ready,
    st_free_handle,
    st_rel_valid,
    st_rel_ready,
    st_rel_handle,
    st_rel_first,
    hold_beat_valid,
    hold_beat_ready,
    hold_beat_data,
    hold_beat_keep,
    hold_beat_first,
    hold_beat_last,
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
    hold_free_words
);

  `include "hfh_defs.vh"
  `include "hfh_hold_store_defs.vh"

  localparam integer G = HFH_SOURCES;
  localparam integer QUERIES = 3;  // reader lookup, reader active, free stage
  localparam integer WRITERS = G + 1;

  input wire clk;
  input wire rst_n;
  input wire clear;

  input wire [G-1:0] src_beat_valid;
  input wire [G*HFH_DATA_W-1:0] src_beat_data;
  input wire [G*HFH_KEEP_W-1:0] src_beat_keep;
  input wire [G-1:0] src_beat_first;
  input wire [G-1:0] src_beat_last;
  output wire fix_beat_ready;

  input wire [G-1:0] src_dec_valid;
  input wire [G-1:0] src_dec_keep;
  input wire [G*HFH_HANDLE_W-1:0] src_dec_handle;

  output wire st_done_valid;
  output wire [HFH_HANDLE_W-1:0] st_done_handle;
  output wire st_done_ok;
  output wire [HFH_BEATS_W-1:0] st_done_beats;

  input wire st_free_valid;
  output wire st_free_ready;
  input wire [HFH_HANDLE_W-1:0] st_free_handle;

  input wire st_rel_valid;
  output wire st_rel_ready;
  input wire [HFH_HANDLE_W-1:0] st_rel_handle;
  output wire st_rel_first;

  output wire hold_beat_valid;
  input wire hold_beat_ready;
  output wire [HFH_DATA_W-1:0] hold_beat_data;
  output wire [HFH_KEEP_W-1:0] hold_beat_keep;
  output wire hold_beat_first;
  output wire hold_beat_last;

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

  output wire [HFH_HOLD_FREE_W-1:0] hold_free_words;

  // ---------------------------------------------------------------------------------------
  // GATHERERS
  // ---------------------------------------------------------------------------------------

  wire [                    G-1:0] g_beat_ready;
  wire                             pool_empty;
  wire [              WRITERS-1:0] spare_req;
  wire [              WRITERS-1:0] spare_grant;
  wire [           HFH_PAGE_W-1:0] spare_page;
  wire [                    G-1:0] g_mem_req;
  wire [                    G-1:0] g_mem_grant;
  wire [   G*HFH_HOLD_WADDR_W-1:0] g_mem_addr;
  wire [    G*HFH_HOLD_WORD_W-1:0] g_mem_data;
  wire [                    G-1:0] g_new_page;
  wire [                    G-1:0] g_link_valid;
  wire [         G*HFH_PAGE_W-1:0] g_link_page;
  wire [                    G-1:0] g_fin_req;
  wire [                    G-1:0] g_fin_grant;
  wire [       G*HFH_HANDLE_W-1:0] g_fin_handle;
  wire [                    G-1:0] g_fin_keep;
  wire [                    G-1:0] g_fin_free;
  wire [         G*HFH_PAGE_W-1:0] g_fin_head;
  wire [        G*HFH_PAGES_W-1:0] g_fin_pages;
  wire [        G*HFH_BEATS_W-1:0] g_fin_beats;
  wire [         G*HFH_KEEP_W-1:0] g_fin_last_keep;
  wire [                    G-1:0] g_fin_failed;
  wire [                    G-1:0] g_overflow;

  wire                             free_set;
  wire [         HFH_HANDLE_W-1:0] free_stage_handle;
  wire [ QUERIES*HFH_HANDLE_W-1:0] query_handle;
  wire [            G*QUERIES-1:0] q_bound;
  wire [            G*QUERIES-1:0] q_queued;
  wire [            G*QUERIES-1:0] q_head_valid;
  wire [ G*QUERIES*HFH_PAGE_W-1:0] q_head;
  wire [G*QUERIES*HFH_WORDS_W-1:0] q_words;
  wire [            G*QUERIES-1:0] q_final;
  wire [G*QUERIES*HFH_BEATS_W-1:0] q_beats;
  wire [ G*QUERIES*HFH_KEEP_W-1:0] q_last_keep;
  wire [            G*QUERIES-1:0] q_failed;

  wire [         HFH_HANDLE_W-1:0] rd_lk_handle;
  wire [         HFH_HANDLE_W-1:0] rd_ac_handle;

  assign query_handle = {free_stage_handle, rd_ac_handle, rd_lk_handle};

  genvar gi;
  generate
    for (gi = 0; gi < G; gi = gi + 1) begin : g_src
      hfh_hold_store_gather #(
          .STALL_EN((gi == HFH_SRC_FIX) ? 1 : 0),
          .QUERIES (QUERIES)
      ) u_gather (
          .clk             (clk),
          .rst_n           (rst_n),
          .clear           (clear),
          .beat_valid      (src_beat_valid[gi]),
          .beat_ready      (g_beat_ready[gi]),
          .beat_data       (src_beat_data[gi*HFH_DATA_W+:HFH_DATA_W]),
          .beat_keep       (src_beat_keep[gi*HFH_KEEP_W+:HFH_KEEP_W]),
          .beat_first      (src_beat_first[gi]),
          .beat_last       (src_beat_last[gi]),
          .dec_valid       (src_dec_valid[gi]),
          .dec_keep        (src_dec_keep[gi]),
          .dec_handle      (src_dec_handle[gi*HFH_HANDLE_W+:HFH_HANDLE_W]),
          .pool_empty      (pool_empty),
          .spare_req       (spare_req[gi]),
          .spare_grant     (spare_grant[gi]),
          .spare_page      (spare_page),
          .mem_req         (g_mem_req[gi]),
          .mem_grant       (g_mem_grant[gi]),
          .mem_addr        (g_mem_addr[gi*HFH_HOLD_WADDR_W+:HFH_HOLD_WADDR_W]),
          .mem_data        (g_mem_data[gi*HFH_HOLD_WORD_W+:HFH_HOLD_WORD_W]),
          .mem_new_page    (g_new_page[gi]),
          .link_valid      (g_link_valid[gi]),
          .link_page       (g_link_page[gi*HFH_PAGE_W+:HFH_PAGE_W]),
          .fin_req         (g_fin_req[gi]),
          .fin_grant       (g_fin_grant[gi]),
          .fin_handle      (g_fin_handle[gi*HFH_HANDLE_W+:HFH_HANDLE_W]),
          .fin_keep        (g_fin_keep[gi]),
          .fin_free        (g_fin_free[gi]),
          .fin_head        (g_fin_head[gi*HFH_PAGE_W+:HFH_PAGE_W]),
          .fin_pages       (g_fin_pages[gi*HFH_PAGES_W+:HFH_PAGES_W]),
          .fin_beats       (g_fin_beats[gi*HFH_BEATS_W+:HFH_BEATS_W]),
          .fin_last_keep   (g_fin_last_keep[gi*HFH_KEEP_W+:HFH_KEEP_W]),
          .fin_failed      (g_fin_failed[gi]),
          .free_set        (free_set),
          .free_handle     (free_stage_handle),
          .query_handle    (query_handle),
          .query_bound     (q_bound[gi*QUERIES+:QUERIES]),
          .query_queued    (q_queued[gi*QUERIES+:QUERIES]),
          .query_head_valid(q_head_valid[gi*QUERIES+:QUERIES]),
          .query_head      (q_head[gi*QUERIES*HFH_PAGE_W+:QUERIES*HFH_PAGE_W]),
          .query_words     (q_words[gi*QUERIES*HFH_WORDS_W+:QUERIES*HFH_WORDS_W]),
          .query_final     (q_final[gi*QUERIES+:QUERIES]),
          .query_beats     (q_beats[gi*QUERIES*HFH_BEATS_W+:QUERIES*HFH_BEATS_W]),
          .query_last_keep (q_last_keep[gi*QUERIES*HFH_KEEP_W+:QUERIES*HFH_KEEP_W]),
          .query_failed    (q_failed[gi*QUERIES+:QUERIES]),
          .overflow        (g_overflow[gi])
      );
    end
  endgenerate

  assign fix_beat_ready = g_beat_ready[HFH_SRC_FIX];

  // Answers per query, one bit or field per gatherer
  wire [            G-1:0] lk_bound;
  wire [            G-1:0] lk_queued;
  wire [            G-1:0] ac_bound;
  wire [            G-1:0] ac_head_valid;
  wire [ G*HFH_PAGE_W-1:0] ac_head;
  wire [G*HFH_WORDS_W-1:0] ac_words;
  wire [            G-1:0] ac_final;
  wire [G*HFH_BEATS_W-1:0] ac_beats;
  wire [ G*HFH_KEEP_W-1:0] ac_last_keep;
  wire [            G-1:0] ac_failed;
  wire [            G-1:0] fr_bound;
  wire [            G-1:0] fr_queued;

  generate
    for (gi = 0; gi < G; gi = gi + 1) begin : g_answer
      assign lk_bound[gi] = q_bound[gi*QUERIES+0];
      assign lk_queued[gi] = q_queued[gi*QUERIES+0];
      assign ac_bound[gi] = q_bound[gi*QUERIES+1];
      assign ac_head_valid[gi] = q_head_valid[gi*QUERIES+1];
      assign ac_head[gi*HFH_PAGE_W+:HFH_PAGE_W] = q_head[(gi*QUERIES+1)*HFH_PAGE_W+:HFH_PAGE_W];
      assign ac_words[gi*HFH_WORDS_W+:HFH_WORDS_W] =
          q_words[(gi*QUERIES+1)*HFH_WORDS_W+:HFH_WORDS_W];
      assign ac_final[gi] = q_final[gi*QUERIES+1];
      assign ac_beats[gi*HFH_BEATS_W+:HFH_BEATS_W] =
          q_beats[(gi*QUERIES+1)*HFH_BEATS_W+:HFH_BEATS_W];
      assign ac_last_keep[gi*HFH_KEEP_W+:HFH_KEEP_W] =
          q_last_keep[(gi*QUERIES+1)*HFH_KEEP_W+:HFH_KEEP_W];
      assign ac_failed[gi] = q_failed[gi*QUERIES+1];
      assign fr_bound[gi] = q_bound[gi*QUERIES+2];
      assign fr_queued[gi] = q_queued[gi*QUERIES+2];
    end
  endgenerate

  // ---------------------------------------------------------------------------------------
  // FINISH
  // ---------------------------------------------------------------------------------------

  // One finished record per cycle, in fixed source order. Its pages go to the freer unless
  // the reader still reads them, which then frees them at its end.
  wire                       job_a_push;
  wire                       job_a_full;
  reg                        fin_valid;
  reg     [HFH_HANDLE_W-1:0] fin_handle;
  reg                        fin_keep;
  reg                        fin_free;
  reg     [  HFH_PAGE_W-1:0] fin_head;
  reg     [ HFH_PAGES_W-1:0] fin_pages;
  reg     [ HFH_BEATS_W-1:0] fin_beats;
  reg     [  HFH_KEEP_W-1:0] fin_last_keep;
  reg                        fin_failed;
  reg     [           G-1:0] fin_grant;
  wire                       reader_owns;
  wire                       fin_to_reader;
  wire                       fin_store;

  integer                    gs;
  always @* begin
    fin_grant     = {G{1'b0}};
    fin_valid     = 1'b0;
    fin_handle    = {HFH_HANDLE_W{1'b0}};
    fin_keep      = 1'b0;
    fin_free      = 1'b0;
    fin_head      = {HFH_PAGE_W{1'b0}};
    fin_pages     = {HFH_PAGES_W{1'b0}};
    fin_beats     = {HFH_BEATS_W{1'b0}};
    fin_last_keep = {HFH_KEEP_W{1'b0}};
    fin_failed    = 1'b0;
    for (gs = G - 1; gs >= 0; gs = gs - 1) begin
      if (g_fin_req[gs] & ~job_a_full) begin
        fin_grant     = {G{1'b0}};
        fin_grant[gs] = 1'b1;
        fin_valid     = 1'b1;
        fin_handle    = g_fin_handle[gs*HFH_HANDLE_W+:HFH_HANDLE_W];
        fin_keep      = g_fin_keep[gs];
        fin_free      = g_fin_free[gs];
        fin_head      = g_fin_head[gs*HFH_PAGE_W+:HFH_PAGE_W];
        fin_pages     = g_fin_pages[gs*HFH_PAGES_W+:HFH_PAGES_W];
        fin_beats     = g_fin_beats[gs*HFH_BEATS_W+:HFH_BEATS_W];
        fin_last_keep = g_fin_last_keep[gs*HFH_KEEP_W+:HFH_KEEP_W];
        fin_failed    = g_fin_failed[gs];
      end
    end
  end

  assign g_fin_grant = fin_grant;
  assign fin_to_reader = fin_valid & fin_keep & ~fin_failed & fin_free & reader_owns;
  // A failed packet is written too, so a release or free that was on its way when it failed
  // finds no pages to read or return.
  assign fin_store = fin_valid & fin_keep;
  assign job_a_push = fin_valid & (fin_pages != {HFH_PAGES_W{1'b0}}) &
      (~fin_keep | fin_failed | (fin_free & ~reader_owns));

  reg                    done_valid_q;
  reg [HFH_HANDLE_W-1:0] done_handle_q;
  reg                    done_ok_q;
  reg [ HFH_BEATS_W-1:0] done_beats_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid_q <= 1'b0;
    end else if (clear) begin
      done_valid_q <= 1'b0;
    end else begin
      done_valid_q <= fin_valid & fin_keep;
    end
  end

  always @(posedge clk) begin
    if (fin_valid) begin
      done_handle_q <= fin_handle;
      done_ok_q     <= ~fin_failed;
      done_beats_q  <= fin_beats;
    end
  end

  assign st_done_valid  = done_valid_q;
  assign st_done_handle = done_handle_q;
  assign st_done_ok     = done_ok_q;
  assign st_done_beats  = done_beats_q;

  // ---------------------------------------------------------------------------------------
  // HANDLE TABLE
  // ---------------------------------------------------------------------------------------

  wire                    rel_accept;
  wire                    fr_read;
  wire                    table_re;
  wire [HFH_HANDLE_W-1:0] table_raddr;
  wire [    HFH_HT_W-1:0] table_rdata;

  assign rel_accept = st_rel_valid & st_rel_ready;
  // A release that meets the finish of its own handle takes the finish itself, so the table
  // is not read at the address being written.
  assign table_re = (rel_accept & ~(fin_store & (fin_handle == st_rel_handle))) | fr_read;
  assign table_raddr = rel_accept ? st_rel_handle : free_stage_handle;

  hfh_ram_1r1w #(
      .WIDTH (HFH_HT_W),
      .DEPTH (HFH_HANDLES),
      .ADDR_W(HFH_HANDLE_W)
  ) u_handles (
      .clk  (clk),
      .we   (fin_store),
      .waddr(fin_handle),
      .wdata({fin_failed, fin_last_keep, fin_beats, fin_head}),
      .re   (table_re),
      .raddr(table_raddr),
      .rdata(table_rdata)
  );

  // ---------------------------------------------------------------------------------------
  // FREE REQUESTS
  // ---------------------------------------------------------------------------------------

  // A handle a gatherer still holds is marked there, one the reader holds is marked in the
  // reader, and any other is read from the handle table and freed. The stage waits in
  // cycles with a finish, so the table and the marks never race a finish of its handle.
  localparam [1:0] FR_CHECK = 2'd0;
  localparam [1:0] FR_READ = 2'd1;
  localparam [1:0] FR_PUSH = 2'd2;

  reg                     fr_valid_q;
  reg  [             1:0] fr_state_q;
  reg  [HFH_HANDLE_W-1:0] fr_handle_q;
  reg  [  HFH_PAGE_W-1:0] fr_head_q;
  reg  [ HFH_PAGES_W-1:0] fr_pages_q;
  wire                    fr_check;
  wire                    fr_to_gather;
  wire                    fr_to_reader;
  wire                    fr_push;
  wire                    fr_done;
  wire                    rd_job_push;
  wire [  HFH_PAGE_W-1:0] rd_job_head;
  wire [ HFH_PAGES_W-1:0] rd_job_pages;
  wire                    job_b_push;
  wire                    job_b_full;
  wire                    free_mark;
  wire [HFH_HANDLE_W-1:0] free_mark_handle;

  // Like every port, no free is taken in reset, in clear or in the cycle after either.
  reg                     fr_open_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fr_open_q <= 1'b0;
    end else if (clear) begin
      fr_open_q <= 1'b0;
    end else begin
      fr_open_q <= 1'b1;
    end
  end

  assign st_free_ready = fr_open_q & ~clear & ~fr_valid_q;
  assign free_stage_handle = fr_handle_q;
  assign fr_check = fr_valid_q & (fr_state_q == FR_CHECK) & ~fin_valid;
  assign fr_to_gather = fr_check & (|fr_bound);
  assign fr_to_reader = fr_check & ~(|fr_bound) & ~(|fr_queued) & reader_owns;
  assign fr_read = fr_check & ~(|fr_bound) & ~(|fr_queued) & ~reader_owns & ~rel_accept;
  assign fr_push = fr_valid_q & (fr_state_q == FR_PUSH) & ~rd_job_push & ~job_b_full;
  assign fr_done = fr_to_gather | fr_to_reader | fr_push;
  assign free_set = fr_to_gather;
  assign free_mark = fin_to_reader | fr_to_reader;
  assign free_mark_handle = fin_valid ? fin_handle : fr_handle_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fr_valid_q <= 1'b0;
      fr_state_q <= FR_CHECK;
    end else if (clear) begin
      fr_valid_q <= 1'b0;
      fr_state_q <= FR_CHECK;
    end else if (st_free_valid & st_free_ready) begin
      fr_valid_q <= 1'b1;
      fr_state_q <= FR_CHECK;
    end else if (fr_done) begin
      fr_valid_q <= 1'b0;
      fr_state_q <= FR_CHECK;
    end else if (fr_read) begin
      fr_state_q <= FR_READ;
    end else if (fr_valid_q & (fr_state_q == FR_READ)) begin
      fr_state_q <= FR_PUSH;
    end
  end

  always @(posedge clk) begin
    if (st_free_valid & st_free_ready) begin
      fr_handle_q <= st_free_handle;
    end
    if (fr_valid_q & (fr_state_q == FR_READ)) begin
      fr_head_q <= table_rdata[HFH_PAGE_W-1:0];
      // The pages of a failed packet went back at its finish.
      fr_pages_q <= table_rdata[HFH_HT_W-1] ? {HFH_PAGES_W{1'b0}} :
          {1'b0, table_rdata[HFH_PAGE_W+5+:3]} +
          {{(HFH_PAGES_W - 1) {1'b0}}, (table_rdata[HFH_PAGE_W+:5] != 5'd0)};
    end
  end

  assign job_b_push = rd_job_push | fr_push;

  // ---------------------------------------------------------------------------------------
  // PAGES
  // ---------------------------------------------------------------------------------------

  wire                        page_used;
  wire                        link_we;
  wire [      HFH_PAGE_W-1:0] link_waddr;
  wire [      HFH_PAGE_W-1:0] link_wdata;
  wire                        rd_link_req;
  wire [      HFH_PAGE_W-1:0] rd_link_page;
  wire                        rd_link_done;
  wire [      HFH_PAGE_W-1:0] rd_link_next;
  wire                        row_page_valid;
  wire                        row_page_ready;
  wire [      HFH_PAGE_W-1:0] row_page;
  wire                        free_push;
  wire [      HFH_PAGE_W-1:0] free_page;
  wire [HFH_PAGE_COUNT_W-1:0] free_pages;

  hfh_hold_store_pages #(
      .WRITERS(WRITERS)
  ) u_pages (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (clear),
      .spare_req      (spare_req),
      .spare_grant    (spare_grant),
      .spare_page     (spare_page),
      .pool_empty     (pool_empty),
      .page_used      (page_used),
      .link_we        (link_we),
      .link_waddr     (link_waddr),
      .link_wdata     (link_wdata),
      .rd_link_req    (rd_link_req),
      .rd_link_page   (rd_link_page),
      .rd_link_done   (rd_link_done),
      .rd_link_next   (rd_link_next),
      .job_a_push     (job_a_push),
      .job_a_head     (fin_head),
      .job_a_pages    (fin_pages),
      .job_a_full     (job_a_full),
      .job_b_push     (job_b_push),
      .job_b_head     (rd_job_push ? rd_job_head : fr_head_q),
      .job_b_pages    (rd_job_push ? rd_job_pages : fr_pages_q),
      .job_b_full     (job_b_full),
      .row_page_valid (row_page_valid),
      .row_page_ready (row_page_ready),
      .row_page       (row_page),
      .free_push      (free_push),
      .free_page      (free_page),
      .free_pages     (free_pages),
      .hold_free_words(hold_free_words)
  );

  // ---------------------------------------------------------------------------------------
  // SUSPECT ROWS
  // ---------------------------------------------------------------------------------------

  wire                        sus_wr_req;
  wire                        sus_wr_grant;
  wire [HFH_HOLD_WADDR_W-1:0] sus_wr_addr;
  wire [ HFH_HOLD_WORD_W-1:0] sus_wr_word;
  wire                        sus_new_page;
  wire                        sus_rd_req;
  wire                        sus_rd_grant;
  wire [HFH_HOLD_WADDR_W-1:0] sus_rd_addr;
  wire [ HFH_HOLD_WORD_W-1:0] mem_rdata;

  hfh_hold_store_sus u_sus (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (clear),
      .sus_wr_valid   (sus_wr_valid),
      .sus_wr_ready   (sus_wr_ready),
      .sus_wr_row     (sus_wr_row),
      .sus_wr_data    (sus_wr_data),
      .sus_wr_last    (sus_wr_last),
      .sus_done_valid (sus_done_valid),
      .sus_done_row   (sus_done_row),
      .sus_done_ok    (sus_done_ok),
      .sus_free_valid (sus_free_valid),
      .sus_free_row   (sus_free_row),
      .sus_rd_valid   (sus_rd_valid),
      .sus_rd_ready   (sus_rd_ready),
      .sus_rd_row     (sus_rd_row),
      .sus_rd_word    (sus_rd_word),
      .sus_rsp_valid  (sus_rsp_valid),
      .sus_rsp_data   (sus_rsp_data),
      .pool_empty     (pool_empty),
      .spare_req      (spare_req[G]),
      .spare_grant    (spare_grant[G]),
      .spare_page     (spare_page),
      .wr_mem_req     (sus_wr_req),
      .wr_mem_grant   (sus_wr_grant),
      .wr_mem_addr    (sus_wr_addr),
      .wr_mem_data    (sus_wr_word),
      .wr_mem_new_page(sus_new_page),
      .rd_mem_req     (sus_rd_req),
      .rd_mem_grant   (sus_rd_grant),
      .rd_mem_addr    (sus_rd_addr),
      .mem_rdata      (mem_rdata),
      .row_page_valid (row_page_valid),
      .row_page_ready (row_page_ready),
      .row_page       (row_page)
  );

  // ---------------------------------------------------------------------------------------
  // RELEASE READER
  // ---------------------------------------------------------------------------------------

  wire                        rd_req;
  wire                        rd_grant;
  wire [HFH_HOLD_WADDR_W-1:0] rd_addr;
  wire [     HFH_WORDS_W-1:0] read_words;
  wire [     HFH_WORDS_W-1:0] read_avail;

  hfh_hold_store_read u_read (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (clear),
      .rel_valid       (st_rel_valid),
      .rel_ready       (st_rel_ready),
      .rel_handle      (st_rel_handle),
      .tab_rdata       (table_rdata),
      .lk_handle       (rd_lk_handle),
      .lk_bound        (lk_bound),
      .lk_queued       (lk_queued),
      .ac_handle       (rd_ac_handle),
      .ac_bound        (ac_bound),
      .ac_head_valid   (ac_head_valid),
      .ac_head         (ac_head),
      .ac_words        (ac_words),
      .ac_final        (ac_final),
      .ac_beats        (ac_beats),
      .ac_last_keep    (ac_last_keep),
      .ac_failed       (ac_failed),
      .fin_valid       (fin_valid),
      .fin_handle      (fin_handle),
      .fin_keep        (fin_keep),
      .fin_head        (fin_head),
      .fin_pages       (fin_pages),
      .fin_beats       (fin_beats),
      .fin_last_keep   (fin_last_keep),
      .fin_failed      (fin_failed),
      .free_mark       (free_mark),
      .free_mark_handle(free_mark_handle),
      .owns            (reader_owns),
      .mem_req         (rd_req),
      .mem_grant       (rd_grant),
      .mem_addr        (rd_addr),
      .mem_rdata       (mem_rdata),
      .rd_link_req     (rd_link_req),
      .rd_link_page    (rd_link_page),
      .rd_link_done    (rd_link_done),
      .rd_link_next    (rd_link_next),
      .job_push        (rd_job_push),
      .job_head        (rd_job_head),
      .job_pages       (rd_job_pages),
      .job_full        (job_b_full),
      .hold_beat_valid (hold_beat_valid),
      .hold_beat_ready (hold_beat_ready),
      .hold_beat_data  (hold_beat_data),
      .hold_beat_keep  (hold_beat_keep),
      .hold_beat_first (hold_beat_first),
      .hold_beat_last  (hold_beat_last),
      .st_rel_first    (st_rel_first),
      .read_words      (read_words),
      .read_avail      (read_avail)
  );

  // ---------------------------------------------------------------------------------------
  // MEMORY PORT
  // ---------------------------------------------------------------------------------------

  // Port controls, observed by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire                        mem_en;
  wire                        mem_we;
  wire [HFH_HOLD_WADDR_W-1:0] mem_addr;
  /* verilator lint_on UNUSEDSIGNAL */

  hfh_hold_store_port u_port (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .g_mem_req   (g_mem_req),
      .g_mem_grant (g_mem_grant),
      .g_mem_addr  (g_mem_addr),
      .g_mem_data  (g_mem_data),
      .g_new_page  (g_new_page),
      .g_link_valid(g_link_valid),
      .g_link_page (g_link_page),
      .rd_req      (rd_req),
      .rd_grant    (rd_grant),
      .rd_addr     (rd_addr),
      .sus_rd_req  (sus_rd_req),
      .sus_rd_grant(sus_rd_grant),
      .sus_rd_addr (sus_rd_addr),
      .sus_wr_req  (sus_wr_req),
      .sus_wr_grant(sus_wr_grant),
      .sus_wr_addr (sus_wr_addr),
      .sus_wr_word (sus_wr_word),
      .sus_new_page(sus_new_page),
      .mem_en      (mem_en),
      .mem_we      (mem_we),
      .mem_addr    (mem_addr),
      .mem_rdata   (mem_rdata),
      .page_used   (page_used),
      .link_we     (link_we),
      .link_waddr  (link_waddr),
      .link_wdata  (link_wdata)
  );

  wire unused_store = (^free_pages) ^ free_push ^ (^free_page) ^ (^read_words) ^
      (^read_avail) ^ (^g_overflow) ^ (^src_beat_first) ^ (^q_head) ^ (^q_words) ^ (^q_beats) ^
      (^q_last_keep);

endmodule
