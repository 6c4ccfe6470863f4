// Release reader: looks a handle up, reads its words behind the writer and sends its beats.

module hfh_hold_store_read (
    clk,
    rst_n,
    clear,
    rel_valid,
    rel_ready,
    rel_handle,
    tab_rdata,
    lk_handle,
    lk_bound,
    lk_queued,
    ac_handle,
    ac_bound,
    ac_head_valid,
    ac_head,
    ac_words,
    ac_final,
    ac_beats,
    ac_last_keep,
    ac_failed,
    fin_valid,
    fin_handle,
    fin_keep,
    fin_head,
    fin_pages,
    fin_beats,
    fin_last_keep,
    fin_failed,
    free_mark,
    free_mark_handle,
    owns,
    mem_req,
    mem_grant,
    mem_addr,
    mem_rdata,
    rd_link_req,
    rd_link_page,
    rd_link_done,
    rd_link_next,
    job_push,
    job_head,
    job_pages,
    job_full,
    hold_beat_valid,
    hold_beat_ready,
    hold_beat_data,
    hold_beat_keep,
    hold_beat_first,
    hold_beat_last,
    st_rel_first,
    read_words,
    read_avail
);

  `include "hfh_defs.vh"
  `include "hfh_hold_store_defs.vh"

  localparam integer G = HFH_SOURCES;
  localparam integer WF_DEPTH = 4;
  localparam integer META_W = 1 + 1 + 1 + 3 + HFH_KEEP_W;  // {term, first, last, beats, keep}
  localparam integer WF_W = META_W + HFH_HOLD_WORD_W;
  localparam integer OUT_W = HFH_DATA_W + HFH_KEEP_W + 2;
  localparam [2:0] WF_LIMIT = WF_DEPTH[2:0];

  input wire clk;
  input wire rst_n;
  input wire clear;

  input wire rel_valid;
  output wire rel_ready;
  input wire [HFH_HANDLE_W-1:0] rel_handle;
  input wire [HFH_HT_W-1:0] tab_rdata;  // handle table word read in the cycle after accept

  // Gatherer answers for the handle being looked up and the handle being read
  output wire [HFH_HANDLE_W-1:0] lk_handle;
  input wire [G-1:0] lk_bound;
  input wire [G-1:0] lk_queued;
  output wire [HFH_HANDLE_W-1:0] ac_handle;
  input wire [G-1:0] ac_bound;
  input wire [G-1:0] ac_head_valid;
  input wire [G*HFH_PAGE_W-1:0] ac_head;
  input wire [G*HFH_WORDS_W-1:0] ac_words;
  input wire [G-1:0] ac_final;
  input wire [G*HFH_BEATS_W-1:0] ac_beats;
  input wire [G*HFH_KEEP_W-1:0] ac_last_keep;
  input wire [G-1:0] ac_failed;

  // Finish granted in this cycle
  input wire fin_valid;
  input wire [HFH_HANDLE_W-1:0] fin_handle;
  input wire fin_keep;
  input wire [HFH_PAGE_W-1:0] fin_head;
  input wire [HFH_PAGES_W-1:0] fin_pages;
  input wire [HFH_BEATS_W-1:0] fin_beats;
  input wire [HFH_KEEP_W-1:0] fin_last_keep;
  input wire fin_failed;

  input wire free_mark;  // free the handle when its read ends
  input wire [HFH_HANDLE_W-1:0] free_mark_handle;
  output wire owns;  // free_mark_handle is looked up or being read

  output wire mem_req;
  input wire mem_grant;
  output wire [HFH_HOLD_WADDR_W-1:0] mem_addr;
  input wire [HFH_HOLD_WORD_W-1:0] mem_rdata;

  output wire rd_link_req;
  output wire [HFH_PAGE_W-1:0] rd_link_page;
  input wire rd_link_done;
  input wire [HFH_PAGE_W-1:0] rd_link_next;

  output wire job_push;
  output wire [HFH_PAGE_W-1:0] job_head;
  output wire [HFH_PAGES_W-1:0] job_pages;
  input wire job_full;

  output wire hold_beat_valid;
  input wire hold_beat_ready;
  output wire [HFH_DATA_W-1:0] hold_beat_data;
  output wire [HFH_KEEP_W-1:0] hold_beat_keep;
  output wire hold_beat_first;
  output wire hold_beat_last;
  output wire st_rel_first;

  output wire [HFH_WORDS_W-1:0] read_words;  // next word to read, for the checker
  output wire [HFH_WORDS_W-1:0] read_avail;

  function [HFH_WORDS_W-1:0] words_of;
    input [HFH_BEATS_W-1:0] beats;
    begin
      words_of = beats[HFH_BEATS_W-1:2] + {{(HFH_WORDS_W - 1) {1'b0}}, (beats[1:0] != 2'd0)};
    end
  endfunction

  function [HFH_PAGES_W-1:0] pages_of;
    input [HFH_BEATS_W-1:0] beats;
    begin
      pages_of = {1'b0, beats[HFH_BEATS_W-1:5]} +
          {{(HFH_PAGES_W - 1) {1'b0}}, (beats[4:0] != 5'd0)};
    end
  endfunction

  // ---------------------------------------------------------------------------------------
  // LOOKUP
  // ---------------------------------------------------------------------------------------

  reg                     lk_valid_q;
  reg                     lk_age_q;  // table data is registered
  reg  [HFH_HANDLE_W-1:0] lk_handle_q;
  reg                     lk_final_q;  // finish seen, its fields below
  reg                     lk_follow_q;  // a gatherer holds the handle
  reg  [             2:0] lk_source_q;
  reg                     lk_free_q;
  reg  [  HFH_PAGE_W-1:0] lk_head_q;
  reg  [ HFH_PAGES_W-1:0] lk_pages_q;
  reg  [ HFH_BEATS_W-1:0] lk_beats_q;
  reg  [  HFH_KEEP_W-1:0] lk_last_keep_q;
  reg                     lk_failed_q;

  wire                    accept;
  wire                    activate;
  wire                    lk_snoop;
  wire                    accept_snoop;
  reg                     lk_hit;
  reg  [             2:0] lk_hit_source;
  wire                    ac_free_slot;

  // No release is taken in reset, in clear or in the cycle after either.
  reg                     open_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
    end else if (clear) begin
      open_q <= 1'b0;
    end else begin
      open_q <= 1'b1;
    end
  end

  assign rel_ready = open_q & ~clear & ~lk_valid_q;
  assign accept = rel_valid & rel_ready;
  assign lk_handle = lk_handle_q;
  assign accept_snoop = fin_valid & fin_keep & (fin_handle == rel_handle) & accept;
  assign lk_snoop = fin_valid & fin_keep & (fin_handle == lk_handle_q) & lk_valid_q & ~lk_final_q;
  assign activate = lk_valid_q & lk_age_q & ac_free_slot;

  // Lookup state including a finish seen in this cycle
  wire                   lk_final_now;
  wire [ HFH_PAGE_W-1:0] lk_head_now;
  wire [HFH_PAGES_W-1:0] lk_pages_now;
  wire [HFH_BEATS_W-1:0] lk_beats_now;
  wire [ HFH_KEEP_W-1:0] lk_last_keep_now;
  wire                   lk_failed_now;

  assign lk_final_now = lk_final_q | lk_snoop;
  assign lk_head_now = lk_snoop ? fin_head : lk_head_q;
  assign lk_pages_now = lk_snoop ? fin_pages : lk_pages_q;
  assign lk_beats_now = lk_snoop ? fin_beats : lk_beats_q;
  assign lk_last_keep_now = lk_snoop ? fin_last_keep : lk_last_keep_q;
  assign lk_failed_now = lk_snoop ? fin_failed : lk_failed_q;

  integer g;
  always @* begin
    lk_hit = 1'b0;
    lk_hit_source = 3'd0;
    for (g = 0; g < G; g = g + 1) begin
      if (lk_bound[g] | lk_queued[g]) begin
        lk_hit = 1'b1;
        lk_hit_source = g[2:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lk_valid_q  <= 1'b0;
      lk_age_q    <= 1'b0;
      lk_final_q  <= 1'b0;
      lk_follow_q <= 1'b0;
      lk_free_q   <= 1'b0;
    end else if (clear) begin
      lk_valid_q  <= 1'b0;
      lk_age_q    <= 1'b0;
      lk_final_q  <= 1'b0;
      lk_follow_q <= 1'b0;
      lk_free_q   <= 1'b0;
    end else if (accept) begin
      lk_valid_q  <= 1'b1;
      lk_age_q    <= 1'b0;
      lk_final_q  <= accept_snoop;
      lk_follow_q <= 1'b0;
      lk_free_q   <= 1'b0;
    end else if (lk_valid_q) begin
      if (activate) begin
        lk_valid_q <= 1'b0;
      end
      lk_age_q <= 1'b1;
      if (lk_snoop) begin
        lk_final_q <= 1'b1;
      end
      if (~lk_age_q) begin
        lk_follow_q <= lk_hit;
      end
      if (free_mark & (free_mark_handle == lk_handle_q)) begin
        lk_free_q <= 1'b1;
      end
    end
  end

  // Table data is captured in the cycle after the read, and a finish seen on the way wins.
  always @(posedge clk) begin
    if (accept) begin
      lk_handle_q <= rel_handle;
    end
    if (accept_snoop | lk_snoop) begin
      lk_head_q      <= fin_head;
      lk_pages_q     <= fin_pages;
      lk_beats_q     <= fin_beats;
      lk_last_keep_q <= fin_last_keep;
      lk_failed_q    <= fin_failed;
    end else if (lk_valid_q & ~lk_age_q & ~lk_final_q) begin
      lk_head_q      <= tab_rdata[HFH_PAGE_W-1:0];
      lk_beats_q     <= tab_rdata[HFH_PAGE_W+:HFH_BEATS_W];
      lk_last_keep_q <= tab_rdata[HFH_HT_W-2-:HFH_KEEP_W];
      lk_pages_q     <= pages_of(tab_rdata[HFH_PAGE_W+:HFH_BEATS_W]);
      lk_failed_q    <= tab_rdata[HFH_HT_W-1];
    end
    if (lk_valid_q & ~lk_age_q) begin
      lk_source_q <= lk_hit_source;
    end
  end

  // ---------------------------------------------------------------------------------------
  // ACTIVE RELEASE
  // ---------------------------------------------------------------------------------------

  reg                     ac_valid_q;
  reg  [HFH_HANDLE_W-1:0] ac_handle_q;
  reg  [             2:0] ac_source_q;
  reg                     ac_final_q;
  reg                     ac_granted_q;  // the packet's finish was granted
  reg                     ac_head_v_q;
  reg  [  HFH_PAGE_W-1:0] ac_head_q;
  reg  [ HFH_PAGES_W-1:0] ac_pages_q;
  reg  [ HFH_BEATS_W-1:0] ac_beats_q;
  reg  [  HFH_KEEP_W-1:0] ac_last_keep_q;
  reg                     ac_failed_q;
  reg                     ac_free_q;
  reg  [ HFH_WORDS_W-1:0] ac_word_q;  // next word to read
  reg  [  HFH_PAGE_W-1:0] ac_page_q;
  reg                     ac_next_v_q;
  reg  [  HFH_PAGE_W-1:0] ac_next_q;
  reg                     ac_link_q;  // link read in flight
  reg                     ac_ending_q;  // every word read, waiting to end
  reg                     inflight_q;
  reg  [      META_W-1:0] inflight_meta_q;

  // Selected gatherer
  wire                    q_bound;
  wire                    q_head_valid;
  wire [  HFH_PAGE_W-1:0] q_head;
  wire [ HFH_WORDS_W-1:0] q_words;
  wire                    q_final;
  wire [ HFH_BEATS_W-1:0] q_beats;
  wire [  HFH_KEEP_W-1:0] q_last_keep;
  wire                    q_failed;

  assign ac_handle = ac_handle_q;
  // The gatherer's answer is registered to keep the handle compares off the memory port
  // path. It lags the writer by a cycle, which only delays the reader, and a finish in
  // between is taken from the finish itself.
  reg                   q_ok_q;  // the registered answer is for the current handle
  reg                   q_bound_q;
  reg                   q_head_valid_q;
  reg [ HFH_PAGE_W-1:0] q_head_q;
  reg [HFH_WORDS_W-1:0] q_words_q;
  reg                   q_final_q;
  reg [HFH_BEATS_W-1:0] q_beats_q;
  reg [ HFH_KEEP_W-1:0] q_last_keep_q;
  reg                   q_failed_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q_ok_q <= 1'b0;
    end else if (clear) begin
      q_ok_q <= 1'b0;
    end else begin
      q_ok_q <= ac_valid_q & ~activate;
    end
  end

  always @(posedge clk) begin
    q_bound_q      <= ac_bound[ac_source_q];
    q_head_valid_q <= ac_head_valid[ac_source_q];
    q_head_q       <= ac_head[ac_source_q*HFH_PAGE_W+:HFH_PAGE_W];
    q_words_q      <= ac_words[ac_source_q*HFH_WORDS_W+:HFH_WORDS_W];
    q_final_q      <= ac_final[ac_source_q];
    q_beats_q      <= ac_beats[ac_source_q*HFH_BEATS_W+:HFH_BEATS_W];
    q_last_keep_q  <= ac_last_keep[ac_source_q*HFH_KEEP_W+:HFH_KEEP_W];
    q_failed_q     <= ac_failed[ac_source_q];
  end

  assign q_bound = q_ok_q & q_bound_q;
  assign q_head_valid = q_head_valid_q;
  assign q_head = q_head_q;
  assign q_words = q_words_q;
  assign q_final = q_final_q;
  assign q_beats = q_beats_q;
  assign q_last_keep = q_last_keep_q;
  assign q_failed = q_failed_q;

  // FINAL STATE OF THE PACKET
  // While the gatherer holds the record its answer is used, then the finish itself.
  wire                   ac_snoop;
  wire                   from_query;
  wire                   now_final;
  wire                   now_head_v;
  wire [ HFH_PAGE_W-1:0] now_head;
  wire [HFH_BEATS_W-1:0] now_beats;
  wire [ HFH_KEEP_W-1:0] now_last_keep;
  wire                   now_failed;
  wire [HFH_WORDS_W-1:0] now_total;
  wire [HFH_WORDS_W-1:0] avail;
  wire                   mark_now;

  assign ac_snoop = ac_valid_q & ~ac_final_q & fin_valid & fin_keep & (fin_handle == ac_handle_q);
  assign from_query = ac_valid_q & ~ac_final_q & ~ac_snoop & q_bound;
  assign now_final = ac_final_q | ac_snoop | (from_query & q_final);
  assign now_head_v = ac_head_v_q | ac_snoop | (from_query & q_head_valid);
  assign now_head = ac_head_v_q ? ac_head_q : ac_snoop ? fin_head : q_head;
  assign now_beats = ac_final_q ? ac_beats_q : ac_snoop ? fin_beats : q_beats;
  assign now_last_keep = ac_final_q ? ac_last_keep_q : ac_snoop ? fin_last_keep : q_last_keep;
  assign now_failed = ac_final_q ? ac_failed_q : ac_snoop ? fin_failed : (from_query & q_failed);
  assign now_total = words_of(now_beats);
  assign avail = (ac_final_q | ac_snoop) ? now_total : from_query ? q_words : {HFH_WORDS_W{1'b0}};

  // WORD READS
  wire                   page_start;
  wire                   page_ok;
  wire [ HFH_PAGE_W-1:0] read_page;
  wire [            2:0] occupancy;
  wire                   credit_ok;
  wire                   read_end;
  wire                   term_push;
  wire                   release_end;
  wire                   grant;
  wire [HFH_WORDS_W-1:0] next_start;
  wire                   last_word;
  wire [            2:0] last_beats;
  wire [     META_W-1:0] read_meta;
  wire                   wf_full;
  wire                   wf_empty;
  wire [            2:0] wf_count;
  wire                   wf_push;
  wire                   wf_pop;
  wire [       WF_W-1:0] wf_in;
  wire [       WF_W-1:0] wf_head;

  assign page_start = (ac_word_q[2:0] == 3'd0);
  assign page_ok = ~page_start | ((ac_word_q == {HFH_WORDS_W{1'b0}}) ? now_head_v : ac_next_v_q);
  assign read_page = ~page_start ? ac_page_q :
      (ac_word_q == {HFH_WORDS_W{1'b0}}) ? now_head : ac_next_q;
  assign occupancy = wf_count + {2'b00, inflight_q};
  assign credit_ok = (occupancy < WF_LIMIT);
  assign mem_req = ac_valid_q & ~ac_ending_q & ~now_failed & (ac_word_q < avail) & page_ok &
      credit_ok;
  assign mem_addr = {read_page, ac_word_q[2:0]};
  assign grant = mem_req & mem_grant;

  assign last_word = now_final & (ac_word_q + 1'b1 == now_total);
  assign last_beats = (now_beats[1:0] == 2'd0) ? 3'd4 : {1'b0, now_beats[1:0]};
  assign read_meta = {
    1'b0,
    (ac_word_q == {HFH_WORDS_W{1'b0}}),
    last_word,
    last_word ? last_beats : 3'd4,
    now_last_keep
  };

  // A failed packet ends with an empty last beat once its reads are back.
  // It waits for the finish, so that st_done comes first.
  assign term_push = ac_valid_q & ~ac_ending_q & now_failed & (ac_granted_q | ac_snoop) &
      ~inflight_q & ~ac_link_q & ~wf_full;
  assign read_end = ac_valid_q & ~ac_ending_q & now_final & ~now_failed &
      ((ac_word_q == now_total) | (grant & last_word));
  assign release_end = ((ac_ending_q & ~ac_link_q) | term_push) &
      (~(ac_free_q | mark_now) | ~job_full);

  // LINK PREFETCH
  // The link of the current page is read once the writer has started the next page.
  assign next_start = {ac_word_q[HFH_WORDS_W-1:3] + {3'b000, ~page_start}, 3'b000};
  assign rd_link_req = ac_valid_q & ~ac_ending_q & ~now_failed &
      (ac_word_q != {HFH_WORDS_W{1'b0}}) & ~ac_next_v_q & ~ac_link_q & (avail > next_start);
  assign rd_link_page = ac_page_q;

  // FREE AT THE END
  assign mark_now = free_mark & (free_mark_handle == ac_handle_q) & ac_valid_q;
  assign owns = (lk_valid_q & (free_mark_handle == lk_handle_q)) |
      (ac_valid_q & (free_mark_handle == ac_handle_q));
  assign job_push = release_end & (ac_free_q | mark_now);
  assign job_head = ac_head_q;
  assign job_pages = ac_pages_q;
  assign ac_free_slot = ~ac_valid_q | release_end;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ac_valid_q <= 1'b0;
      ac_final_q <= 1'b0;
      ac_granted_q <= 1'b0;
      ac_head_v_q <= 1'b0;
      ac_free_q <= 1'b0;
      ac_word_q <= {HFH_WORDS_W{1'b0}};
      ac_next_v_q <= 1'b0;
      ac_link_q <= 1'b0;
      ac_ending_q <= 1'b0;
      inflight_q <= 1'b0;
    end else if (clear) begin
      ac_valid_q <= 1'b0;
      ac_final_q <= 1'b0;
      ac_granted_q <= 1'b0;
      ac_head_v_q <= 1'b0;
      ac_free_q <= 1'b0;
      ac_word_q <= {HFH_WORDS_W{1'b0}};
      ac_next_v_q <= 1'b0;
      ac_link_q <= 1'b0;
      ac_ending_q <= 1'b0;
      inflight_q <= 1'b0;
    end else begin
      inflight_q <= grant;

      if (activate) begin
        ac_valid_q <= 1'b1;
        ac_final_q <= lk_final_now | ~lk_follow_q;
        ac_granted_q <= lk_final_now | ~lk_follow_q;
        ac_head_v_q <= lk_final_now | ~lk_follow_q;
        ac_free_q <= lk_free_q | (free_mark & (free_mark_handle == lk_handle_q));
        ac_word_q <= {HFH_WORDS_W{1'b0}};
        ac_next_v_q <= 1'b0;
        ac_link_q <= 1'b0;
        ac_ending_q <= 1'b0;
      end else if (release_end) begin
        ac_valid_q  <= 1'b0;
        ac_ending_q <= 1'b0;
      end else if (ac_valid_q) begin
        if (ac_snoop | (from_query & q_final)) begin
          ac_final_q <= 1'b1;
        end
        if (now_head_v) begin
          ac_head_v_q <= 1'b1;
        end
        if (ac_snoop) begin
          ac_granted_q <= 1'b1;
        end
        if (mark_now) begin
          ac_free_q <= 1'b1;
        end
        if (grant) begin
          ac_word_q <= ac_word_q + 1'b1;
          if (page_start & (ac_word_q != {HFH_WORDS_W{1'b0}})) begin
            ac_next_v_q <= 1'b0;
          end
        end
        if (rd_link_req) begin
          ac_link_q <= 1'b1;
        end else if (rd_link_done) begin
          ac_link_q   <= 1'b0;
          ac_next_v_q <= 1'b1;
        end
        if (read_end) begin
          ac_ending_q <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (activate) begin
      ac_handle_q    <= lk_handle_q;
      ac_source_q    <= lk_source_q;
      ac_head_q      <= lk_head_now;
      ac_pages_q     <= lk_pages_now;
      ac_beats_q     <= lk_beats_now;
      ac_last_keep_q <= lk_last_keep_now;
      ac_failed_q    <= lk_failed_now;
    end else begin
      if (ac_snoop) begin
        ac_pages_q <= fin_pages;
      end
      if (now_final & ~ac_final_q) begin
        ac_beats_q     <= now_beats;
        ac_last_keep_q <= now_last_keep;
        ac_failed_q    <= now_failed;
      end
      if (now_head_v & ~ac_head_v_q) begin
        ac_head_q <= now_head;
      end
    end
    if (grant & page_start) begin
      ac_page_q <= read_page;
    end
    if (rd_link_done) begin
      ac_next_q <= rd_link_next;
    end
    if (grant) begin
      inflight_meta_q <= read_meta;
    end
  end

  // ---------------------------------------------------------------------------------------
  // WORD BUFFER AND BEATS
  // ---------------------------------------------------------------------------------------

  // Memory data goes straight into the buffer flops.
  assign wf_push = inflight_q | term_push;
  assign wf_in = inflight_q ? {inflight_meta_q, mem_rdata} :
      {1'b1, (ac_word_q == {HFH_WORDS_W{1'b0}}), 1'b1, 3'd1, {HFH_KEEP_W{1'b0}},
       {HFH_HOLD_WORD_W{1'b0}}};

  hfh_fifo #(
      .WIDTH(WF_W),
      .DEPTH(WF_DEPTH)
  ) u_words (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .push     (wf_push),
      .push_data(wf_in),
      .full     (wf_full),
      .pop      (wf_pop),
      .pop_data (wf_head),
      .empty    (wf_empty),
      .count    (wf_count)
  );

  reg  [           1:0] beat_index_q;
  wire                  h_term;
  wire                  h_first;
  wire                  h_last;
  wire [           2:0] h_beats;
  wire [HFH_KEEP_W-1:0] h_keep;
  wire                  out_ready;
  wire                  out_take;
  wire                  out_last_of_word;
  wire [     OUT_W-1:0] out_word;
  wire [     OUT_W-1:0] skid_word;
  wire [HFH_DATA_W-1:0] out_data;
  wire                  out_first;
  wire                  out_last;

  assign {h_term, h_first, h_last, h_beats, h_keep} = wf_head[WF_W-1:HFH_HOLD_WORD_W];
  assign out_last_of_word = ({1'b0, beat_index_q} + 3'd1 == h_beats);
  assign out_data = wf_head[beat_index_q*HFH_DATA_W+:HFH_DATA_W];
  assign out_first = h_first & (beat_index_q == 2'd0);
  assign out_last = h_last & out_last_of_word;
  assign out_word = {
    out_first,
    out_last,
    (out_last & ~h_term) ? h_keep : (h_term ? {HFH_KEEP_W{1'b0}} : {HFH_KEEP_W{1'b1}}),
    h_term ? {HFH_DATA_W{1'b0}} : out_data
  };
  assign out_take = ~wf_empty & out_ready;
  assign wf_pop = out_take & out_last_of_word;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_index_q <= 2'd0;
    end else if (clear) begin
      beat_index_q <= 2'd0;
    end else if (out_take) begin
      beat_index_q <= out_last_of_word ? 2'd0 : beat_index_q + 2'd1;
    end
  end

  hfh_skid #(
      .WIDTH(OUT_W)
  ) u_out (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (clear),
      .s_valid(~wf_empty),
      .s_ready(out_ready),
      .s_data (out_word),
      .m_valid(hold_beat_valid),
      .m_ready(hold_beat_ready),
      .m_data (skid_word)
  );

  assign {hold_beat_first, hold_beat_last, hold_beat_keep, hold_beat_data} = skid_word;
  assign st_rel_first = hold_beat_valid & hold_beat_ready & hold_beat_first;

  assign read_words = ac_word_q;
  assign read_avail = avail;

endmodule
