// Handshake, page ownership and reader assertions for hfh_hold_store.

module hfh_hold_store_chk #(
    parameter int SOURCES = 5,
    parameter int PAGES   = 1024,
    parameter int WORDS   = 8192
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 clear,
    // Ports
    input logic [  SOURCES-1:0] src_beat_valid,
    input logic [SOURCES*8-1:0] src_beat_keep,
    input logic [  SOURCES-1:0] src_beat_last,
    input logic                 fix_beat_ready,
    input logic                 st_free_valid,
    input logic                 st_free_ready,
    input logic [          9:0] st_free_handle,
    input logic                 st_rel_valid,
    input logic                 st_rel_ready,
    input logic [          9:0] st_rel_handle,
    input logic                 hold_beat_valid,
    input logic                 hold_beat_ready,
    input logic [         63:0] hold_beat_data,
    input logic [          7:0] hold_beat_keep,
    input logic                 hold_beat_first,
    input logic                 hold_beat_last,
    input logic                 sus_wr_valid,
    input logic                 sus_wr_ready,
    input logic [          5:0] sus_wr_row,
    input logic [         63:0] sus_wr_data,
    input logic                 sus_wr_last,
    input logic                 sus_rd_valid,
    input logic                 sus_rd_ready,
    input logic [          5:0] sus_rd_row,
    input logic [          5:0] sus_rd_word,
    input logic                 st_done_valid,
    input logic                 sus_done_valid,
    input logic                 sus_rsp_valid,
    input logic [         13:0] hold_free_words,
    // Internals
    input logic [  SOURCES-1:0] g_overflow,
    input logic                 mem_en,
    input logic                 mem_we,
    input logic [         12:0] mem_addr,
    input logic                 page_used,
    input logic                 free_push,
    input logic [          9:0] free_page,
    input logic [         10:0] free_pages,
    input logic                 rd_grant,
    input logic [          6:0] read_words,
    input logic [          6:0] read_avail,
    input logic [         63:0] row_valid,
    input logic                 sus_rd_grant
);

  // KNOWN CONTROLS
  a_controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        fix_beat_ready,
        st_free_ready,
        st_rel_ready,
        hold_beat_valid,
        sus_wr_ready,
        sus_rd_ready,
        st_done_valid,
        sus_done_valid,
        sus_rsp_valid,
        hold_free_words,
        mem_en
      }
  ))
  else $error("%m: unknown control output");

  // HANDSHAKES
  a_free_hold :
  assert property (@(posedge clk) disable iff (!rst_n || clear) (st_free_valid && !st_free_ready)
      |=> (st_free_valid && $stable(
      st_free_handle
  )))
  else $error("%m: st_free dropped or changed before ready");

  a_rel_hold :
  assert property (@(posedge clk) disable iff (!rst_n || clear) (st_rel_valid && !st_rel_ready)
      |=> (st_rel_valid && $stable(
      st_rel_handle
  )))
  else $error("%m: st_rel dropped or changed before ready");

  a_sus_wr_hold :
  assert property (@(posedge clk) disable iff (!rst_n || clear) (sus_wr_valid && !sus_wr_ready)
      |=> (sus_wr_valid && $stable(
      {sus_wr_row, sus_wr_data, sus_wr_last}
  )))
  else $error("%m: sus_wr dropped or changed before ready");

  a_sus_rd_hold :
  assert property (@(posedge clk) disable iff (!rst_n || clear) (sus_rd_valid && !sus_rd_ready)
      |=> (sus_rd_valid && $stable(
      {sus_rd_row, sus_rd_word}
  )))
  else $error("%m: sus_rd dropped or changed before ready");

  a_hold_beat_hold :
  assert property (@(posedge clk) disable iff (!rst_n || clear) (hold_beat_valid &&
      !hold_beat_ready) |=> (hold_beat_valid && $stable(
      {hold_beat_data, hold_beat_keep, hold_beat_first, hold_beat_last}
  )))
  else $error("%m: hold beat dropped or changed before ready");

  a_sus_rd_word :
  assert property (@(posedge clk) disable iff (!rst_n) sus_rd_valid |-> sus_rd_word < 47)
  else $error("%m: suspect read of word %0d", sus_rd_word);

  // SOURCE BEATS
  for (genvar g = 0; g < SOURCES; g++) begin : g_src
    a_keep_full :
    assert property (@(posedge clk) disable iff (!rst_n) (src_beat_valid[g] &&
        !src_beat_last[g]) |-> src_beat_keep[g*8+:8] == 8'hFF)
    else $error("%m: source %0d beat that is not last has keep %02x", g, src_beat_keep[g*8+:8]);

    a_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n || clear) !g_overflow[g])
    else $error("%m: gatherer %0d lost a beat or a decision", g);
  end

  // PAGE OWNERSHIP
  // A page is on a chain from the write of its first word until it is freed.
  bit          used       [PAGES];
  bit          filled     [WORDS];
  int unsigned used_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n || clear) begin
      used_count <= 0;
      for (int p = 0; p < PAGES; p++) used[p] <= 1'b0;
      for (int w = 0; w < WORDS; w++) filled[w] <= 1'b0;
    end else begin
      if (page_used) used[mem_addr[12:3]] <= 1'b1;
      if (free_push) begin
        used[free_page] <= 1'b0;
        for (int w = 0; w < 8; w++) filled[{free_page, 3'(w)}] <= 1'b0;
      end
      if (mem_en && mem_we) filled[mem_addr] <= 1'b1;
      used_count <= used_count + page_used - free_push;
    end
  end

  a_page_twice :
  assert property (@(posedge clk) disable iff (!rst_n || clear) page_used |-> !used[mem_addr[12:3]])
  else $error("%m: page %0d put on a second chain", mem_addr[12:3]);

  a_page_not_used :
  assert property (@(posedge clk) disable iff (!rst_n || clear) free_push |-> used[free_page])
  else $error("%m: page %0d freed while on no chain", free_page);

  a_free_same_cycle :
  assert property (@(posedge clk) disable iff (!rst_n || clear) !(page_used && free_push &&
      mem_addr[12:3] == free_page))
  else $error("%m: page %0d taken and freed in one cycle", free_page);

  a_page_sum :
  assert property (@(posedge clk) disable iff (!rst_n || clear) free_pages + used_count == PAGES)
  else $error("%m: %0d free pages and %0d used pages", free_pages, used_count);

  a_free_words :
  assert property (@(posedge clk) disable iff (!rst_n) hold_free_words == {free_pages, 3'b000})
  else $error("%m: hold_free_words %0d for %0d free pages", hold_free_words, free_pages);

  // READS BEHIND THE WRITER
  a_read_written :
  assert property (@(posedge clk) disable iff (!rst_n || clear) (mem_en && !mem_we) |->
      filled[mem_addr])
  else
    $error(
        "%m: word %0d read before it was written (reader %b, suspect read %b)",
        mem_addr,
        rd_grant,
        sus_rd_grant
    );

  a_reader_behind :
  assert property (@(posedge clk) disable iff (!rst_n || clear) rd_grant |-> read_words <
      read_avail)
  else $error("%m: reader at word %0d with %0d written", read_words, read_avail);

  a_row_stored :
  assert property (@(posedge clk) disable iff (!rst_n || clear) (sus_rd_valid && sus_rd_ready)
      |-> row_valid[sus_rd_row])
  else $error("%m: read of suspect row %0d that is not stored", sus_rd_row);

  // READY AROUND RESETS
  // Every ready is low in each clear cycle and in the first cycle after a clear or rst_n.
  logic after_reset_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) after_reset_q <= 1'b1;
    else after_reset_q <= clear;
  end

  a_reset_ready :
  assert property (@(posedge clk) disable iff (!rst_n) (clear || after_reset_q) |-> !(fix_beat_ready ||
      sus_wr_ready || sus_rd_ready || st_rel_ready || st_free_ready))
  else
    $error(
        "%m: ready in reset or in the cycle after it (fix %b, sus_wr %b, sus_rd %b, st_rel %b, st_free %b)",
        fix_beat_ready,
        sus_wr_ready,
        sus_rd_ready,
        st_rel_ready,
        st_free_ready
    );

endmodule

bind hfh_hold_store hfh_hold_store_chk u_hfh_hold_store_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .clear          (clear),
    .src_beat_valid (src_beat_valid),
    .src_beat_keep  (src_beat_keep),
    .src_beat_last  (src_beat_last),
    .fix_beat_ready (fix_beat_ready),
    .st_free_valid  (st_free_valid),
    .st_free_ready  (st_free_ready),
    .st_free_handle (st_free_handle),
    .st_rel_valid   (st_rel_valid),
    .st_rel_ready   (st_rel_ready),
    .st_rel_handle  (st_rel_handle),
    .hold_beat_valid(hold_beat_valid),
    .hold_beat_ready(hold_beat_ready),
    .hold_beat_data (hold_beat_data),
    .hold_beat_keep (hold_beat_keep),
    .hold_beat_first(hold_beat_first),
    .hold_beat_last (hold_beat_last),
    .sus_wr_valid   (sus_wr_valid),
    .sus_wr_ready   (sus_wr_ready),
    .sus_wr_row     (sus_wr_row),
    .sus_wr_data    (sus_wr_data),
    .sus_wr_last    (sus_wr_last),
    .sus_rd_valid   (sus_rd_valid),
    .sus_rd_ready   (sus_rd_ready),
    .sus_rd_row     (sus_rd_row),
    .sus_rd_word    (sus_rd_word),
    .st_done_valid  (st_done_valid),
    .sus_done_valid (sus_done_valid),
    .sus_rsp_valid  (sus_rsp_valid),
    .hold_free_words(hold_free_words),
    .g_overflow     (g_overflow),
    .mem_en         (mem_en),
    .mem_we         (mem_we),
    .mem_addr       (mem_addr),
    .page_used      (page_used),
    .free_push      (free_push),
    .free_page      (free_page),
    .free_pages     (free_pages),
    .rd_grant       (rd_grant),
    .read_words     (read_words),
    .read_avail     (read_avail),
    .row_valid      (u_sus.row_valid_q),
    .sus_rd_grant   (sus_rd_grant)
);
