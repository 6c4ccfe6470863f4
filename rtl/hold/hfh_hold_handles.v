// Hold handles: free list, one ready handle per source, and the frees sent to the store.

module hfh_hold_handles (
    clk,
    rst_n,
    clear,
    take_valid,
    take_handle,
    hdl_valid,
    hdl_handle,
    free_valid,
    free_ready,
    free_handle,
    st_free_valid,
    st_free_ready,
    st_free_handle,
    st_done_valid,
    st_done_handle,
    st_done_ok,
    handle_failed,
    handles_free
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hfh_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam S = HFH_SOURCES;
  localparam H_W = HFH_HANDLE_W;
  localparam COUNT_W = HFH_HANDLE_W + 1;
  localparam PREFETCH = 4;
  localparam [COUNT_W-1:0] ALL_HANDLES = HFH_HANDLES;
  localparam [COUNT_W-1:0] FIRST_FRESH = S;

  input wire clk;
  input wire rst_n;
  input wire clear;

  // READY HANDLES
  input wire [S-1:0] take_valid;
  input wire [S*H_W-1:0] take_handle;
  output reg [S-1:0] hdl_valid;
  output reg [S*H_W-1:0] hdl_handle;

  // FREES FROM THE ORDERING PART
  input wire free_valid;
  output wire free_ready;
  input wire [H_W-1:0] free_handle;

  // STORE
  output wire st_free_valid;
  input wire st_free_ready;
  output wire [H_W-1:0] st_free_handle;
  input wire st_done_valid;
  input wire [H_W-1:0] st_done_handle;
  input wire st_done_ok;
  output reg [HFH_HANDLES-1:0] handle_failed;  // the store could not keep the packet
  output wire [COUNT_W-1:0] handles_free;

  // FREE QUEUE TO THE STORE
  wire free_full;
  wire free_empty;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [3:0] free_count;  // read by the bound checker
  /* verilator lint_on UNUSEDSIGNAL */
  wire st_free_fire;

  hfh_fifo #(
      .WIDTH(H_W),
      .DEPTH(8)
  ) u_free_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .push     (free_valid & ~free_full),
      .push_data(free_handle),
      .full     (free_full),
      .pop      (st_free_fire),
      .pop_data (st_free_handle),
      .empty    (free_empty),
      .count    (free_count)
  );

  assign free_ready = ~free_full;
  assign st_free_valid = ~free_empty;
  assign st_free_fire = st_free_valid & st_free_ready;

  // HANDLE RETURN
  // A handle goes back to the free list only when the store has both finished writing
  // it and accepted its free, because the store keys both events by the handle.
  reg [HFH_HANDLES-1:0] done_q;
  reg [HFH_HANDLES-1:0] freed_q;
  reg [HFH_HANDLES-1:0] done_d;
  reg [HFH_HANDLES-1:0] freed_d;
  reg return_free;
  reg return_done;

  always @* begin
    done_d = done_q;
    freed_d = freed_q;
    return_free = 1'b0;
    return_done = 1'b0;
    if (st_free_fire) begin
      if (done_q[st_free_handle] || (st_done_valid && st_done_handle == st_free_handle)) begin
        return_free = 1'b1;
        done_d[st_free_handle] = 1'b0;
      end else begin
        freed_d[st_free_handle] = 1'b1;
      end
    end
    if (st_done_valid && !(st_free_fire && st_done_handle == st_free_handle)) begin
      if (freed_q[st_done_handle]) begin
        return_done = 1'b1;
        freed_d[st_done_handle] = 1'b0;
      end else begin
        done_d[st_done_handle] = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q  <= {HFH_HANDLES{1'b0}};
      freed_q <= {HFH_HANDLES{1'b0}};
    end else if (clear) begin
      done_q  <= {HFH_HANDLES{1'b0}};
      freed_q <= {HFH_HANDLES{1'b0}};
    end else begin
      done_q  <= done_d;
      freed_q <= freed_d;
    end
  end

  // STORE FAILURES
  always @(posedge clk or negedge rst_n) begin : b_failed
    integer g;

    if (!rst_n) begin
      handle_failed <= {HFH_HANDLES{1'b0}};
    end else if (clear) begin
      handle_failed <= {HFH_HANDLES{1'b0}};
    end else begin
      for (g = 0; g < S; g = g + 1) begin
        if (take_valid[g]) begin
          handle_failed[take_handle[g*H_W+:H_W]] <= 1'b0;
        end
      end
      if (st_done_valid && !st_done_ok) begin
        handle_failed[st_done_handle] <= 1'b1;
      end
    end
  end

  // Two returns can meet in one cycle, so the one from st_done waits in a small queue.
  /* verilator lint_off UNUSEDSIGNAL */
  wire done_full;  // read by the bound checker
  wire done_empty;
  wire [H_W-1:0] done_head;
  wire [2:0] done_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire done_pop;

  hfh_fifo #(
      .WIDTH(H_W),
      .DEPTH(4)
  ) u_return_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .push     (return_done),
      .push_data(st_done_handle),
      .full     (done_full),
      .pop      (done_pop),
      .pop_data (done_head),
      .empty    (done_empty),
      .count    (done_count)
  );

  assign done_pop = ~return_free & ~done_empty;

  // FREE LIST
  // Handles never given out since the reset come from a counter, so the list starts empty.
  reg [COUNT_W-1:0] fresh_q;
  reg [H_W-1:0] wr_ptr_q;
  reg [H_W-1:0] rd_ptr_q;
  reg [COUNT_W-1:0] listed_q;
  reg [COUNT_W-1:0] free_total_q;
  wire list_push;
  wire [H_W-1:0] list_push_handle;
  wire list_read;
  wire [H_W-1:0] list_rdata;
  reg read_q;
  reg read2_q;
  reg [H_W-1:0] read_handle_q;

  assign list_push = return_free | done_pop;
  assign list_push_handle = return_free ? st_free_handle : done_head;

  hfh_ram_1r1w #(
      .WIDTH(H_W),
      .DEPTH(HFH_HANDLES)
  ) u_list (
      .clk  (clk),
      .we   (list_push),
      .waddr(wr_ptr_q),
      .wdata(list_push_handle),
      .re   (list_read),
      .raddr(rd_ptr_q),
      .rdata(list_rdata)
  );

  // PREFETCH
  /* verilator lint_off UNUSEDSIGNAL */
  wire pf_full;  // read by the bound checker
  /* verilator lint_on UNUSEDSIGNAL */
  wire pf_empty;
  wire [H_W-1:0] pf_head;
  wire [2:0] pf_count;
  wire pf_pop;
  wire [2:0] pf_inflight;

  assign pf_inflight = {2'b00, read_q} + {2'b00, read2_q};
  assign list_read   = (listed_q != {COUNT_W{1'b0}}) && ((pf_count + pf_inflight) < PREFETCH[2:0]);

  hfh_fifo #(
      .WIDTH(H_W),
      .DEPTH(PREFETCH)
  ) u_prefetch (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .push     (read2_q),
      .push_data(read_handle_q),
      .full     (pf_full),
      .pop      (pf_pop),
      .pop_data (pf_head),
      .empty    (pf_empty),
      .count    (pf_count)
  );

  // REFILL
  // One source is refilled per cycle, the lowest one without a handle.
  reg [S-1:0] refill;
  reg give_fresh;
  reg give_list;
  reg [S-1:0] need;

  always @* begin : b_refill
    integer g;

    need = ~hdl_valid | take_valid;
    refill = {S{1'b0}};
    give_fresh = 1'b0;
    give_list = 1'b0;
    for (g = S - 1; g >= 0; g = g - 1) begin
      if (need[g] && !take_valid[g]) begin
        refill = {S{1'b0}};
        refill[g] = 1'b1;
      end
    end
    if (|refill) begin
      if (fresh_q != ALL_HANDLES) begin
        give_fresh = 1'b1;
      end else if (!pf_empty) begin
        give_list = 1'b1;
      end
    end
  end

  assign pf_pop = give_list;

  // Handles 0 to 4 are ready from the reset, so every source can keep a packet decided in
  // the first cycle after a reset or clear.
  always @(posedge clk or negedge rst_n) begin : b_ready
    integer g;

    if (!rst_n) begin
      hdl_valid <= {S{1'b1}};
      for (g = 0; g < S; g = g + 1) begin
        hdl_handle[g*H_W+:H_W] <= g[H_W-1:0];
      end
      fresh_q <= FIRST_FRESH;
      wr_ptr_q <= {H_W{1'b0}};
      rd_ptr_q <= {H_W{1'b0}};
      listed_q <= {COUNT_W{1'b0}};
      free_total_q <= ALL_HANDLES - FIRST_FRESH;
      read_q <= 1'b0;
      read2_q <= 1'b0;
      read_handle_q <= {H_W{1'b0}};
    end else if (clear) begin
      hdl_valid <= {S{1'b1}};
      for (g = 0; g < S; g = g + 1) begin
        hdl_handle[g*H_W+:H_W] <= g[H_W-1:0];
      end
      fresh_q <= FIRST_FRESH;
      wr_ptr_q <= {H_W{1'b0}};
      rd_ptr_q <= {H_W{1'b0}};
      listed_q <= {COUNT_W{1'b0}};
      free_total_q <= ALL_HANDLES - FIRST_FRESH;
      read_q <= 1'b0;
      read2_q <= 1'b0;
    end else begin
      for (g = 0; g < S; g = g + 1) begin
        if (take_valid[g]) begin
          hdl_valid[g] <= 1'b0;
        end
        if (refill[g] && (give_fresh || give_list)) begin
          hdl_valid[g] <= 1'b1;
          hdl_handle[g*H_W+:H_W] <= give_fresh ? fresh_q[H_W-1:0] : pf_head;
        end
      end
      if (give_fresh) begin
        fresh_q <= fresh_q + 1'b1;
      end
      if (list_push) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (list_read) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      listed_q <= listed_q + {{(COUNT_W - 1) {1'b0}}, list_push} -
          {{(COUNT_W - 1) {1'b0}}, list_read};
      free_total_q <= free_total_q + {{(COUNT_W - 1) {1'b0}}, list_push} -
          {{(COUNT_W - 1) {1'b0}}, give_fresh | give_list};
      read_q <= list_read;
      read2_q <= read_q;
      read_handle_q <= list_rdata;
    end
  end

  assign handles_free = free_total_q;

endmodule
