// Memory port of the hold store: request arbitration and the single-port page memory.

module hfh_hold_store_port (
    clk,
    rst_n,
    clear,
    g_mem_req,
    g_mem_grant,
    g_mem_addr,
    g_mem_data,
    g_new_page,
    g_link_valid,
    g_link_page,
    rd_req,
    rd_grant,
    rd_addr,
    sus_rd_req,
    sus_rd_grant,
    sus_rd_addr,
    sus_wr_req,
    sus_wr_grant,
    sus_wr_addr,
    sus_wr_word,
    sus_new_page,
    mem_en,
    mem_we,
    mem_addr,
    mem_rdata,
    page_used,
    link_we,
    link_waddr,
    link_wdata
);

  `include "hfh_defs.vh"
  `include "hfh_hold_store_defs.vh"

  localparam integer G = HFH_SOURCES;

  input wire clk;
  input wire rst_n;
  input wire clear;

  input wire [G-1:0] g_mem_req;
  output wire [G-1:0] g_mem_grant;
  input wire [G*HFH_HOLD_WADDR_W-1:0] g_mem_addr;
  input wire [G*HFH_HOLD_WORD_W-1:0] g_mem_data;
  input wire [G-1:0] g_new_page;
  input wire [G-1:0] g_link_valid;
  input wire [G*HFH_PAGE_W-1:0] g_link_page;

  input wire rd_req;
  output wire rd_grant;
  input wire [HFH_HOLD_WADDR_W-1:0] rd_addr;

  input wire sus_rd_req;
  output wire sus_rd_grant;
  input wire [HFH_HOLD_WADDR_W-1:0] sus_rd_addr;
  input wire sus_wr_req;
  output wire sus_wr_grant;
  input wire [HFH_HOLD_WADDR_W-1:0] sus_wr_addr;
  input wire [HFH_HOLD_WORD_W-1:0] sus_wr_word;
  input wire sus_new_page;

  output wire mem_en;
  output wire mem_we;
  output reg [HFH_HOLD_WADDR_W-1:0] mem_addr;
  output wire [HFH_HOLD_WORD_W-1:0] mem_rdata;

  output wire page_used;
  output wire link_we;
  output wire [HFH_PAGE_W-1:0] link_waddr;
  output wire [HFH_PAGE_W-1:0] link_wdata;

  // ARBITRATION
  // Lines 0 to 3 in fixed order, then the reader, then fix, suspect read and suspect write
  // in round robin order.
  localparam integer SHARED = 3;

  reg     [         SHARED-1:0] rr_q;  // one-hot, the shared requester asked first
  wire    [         SHARED-1:0] shared_req;
  reg     [         SHARED-1:0] shared_grant;
  wire                          line_busy;
  reg     [                3:0] line_grant;
  reg     [HFH_HOLD_WORD_W-1:0] mem_wdata;
  reg                           mem_new_page;
  reg                           mem_link_valid;
  reg     [     HFH_PAGE_W-1:0] mem_link_page;

  integer                       l;
  reg                           line_taken;
  always @* begin
    line_grant = 4'd0;
    line_taken = 1'b0;
    for (l = 0; l < 4; l = l + 1) begin
      if (g_mem_req[l] & ~line_taken) begin
        line_grant[l] = 1'b1;
        line_taken    = 1'b1;
      end
    end
  end

  assign line_busy  = |g_mem_req[3:0];
  assign rd_grant   = ~line_busy & rd_req;
  assign shared_req = {sus_wr_req, sus_rd_req, g_mem_req[HFH_SRC_FIX]};

  integer s;
  integer t;
  reg     shared_taken;
  always @* begin
    shared_grant = {SHARED{1'b0}};
    shared_taken = 1'b0;
    for (s = 0; s < SHARED; s = s + 1) begin
      for (t = 0; t < SHARED; t = t + 1) begin
        if (rr_q[s] & shared_req[(s+t)%SHARED] & ~shared_taken & ~line_busy & ~rd_req) begin
          shared_grant[(s+t)%SHARED] = 1'b1;
          shared_taken = 1'b1;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_q <= {{(SHARED - 1) {1'b0}}, 1'b1};
    end else if (clear) begin
      rr_q <= {{(SHARED - 1) {1'b0}}, 1'b1};
    end else if (|shared_grant) begin
      rr_q <= {shared_grant[SHARED-2:0], shared_grant[SHARED-1]};
    end
  end

  assign g_mem_grant = {shared_grant[0], line_grant};
  assign sus_rd_grant = shared_grant[1];
  assign sus_wr_grant = shared_grant[2];
  assign mem_en = (|line_grant) | rd_grant | (|shared_grant);
  assign mem_we = (|line_grant) | shared_grant[0] | shared_grant[2];

  // The grants are one-hot, so the port inputs are an AND-OR of the requesters.
  integer m;
  always @* begin
    mem_addr = (rd_addr & {HFH_HOLD_WADDR_W{rd_grant}}) |
        (sus_rd_addr & {HFH_HOLD_WADDR_W{shared_grant[1]}}) |
        (sus_wr_addr & {HFH_HOLD_WADDR_W{shared_grant[2]}});
    mem_wdata = sus_wr_word & {HFH_HOLD_WORD_W{shared_grant[2]}};
    mem_new_page = sus_new_page & shared_grant[2];
    mem_link_valid = 1'b0;
    mem_link_page = {HFH_PAGE_W{1'b0}};
    for (m = 0; m < G; m = m + 1) begin
      mem_addr = mem_addr |
          (g_mem_addr[m*HFH_HOLD_WADDR_W+:HFH_HOLD_WADDR_W] & {HFH_HOLD_WADDR_W{g_mem_grant[m]}});
      mem_wdata = mem_wdata |
          (g_mem_data[m*HFH_HOLD_WORD_W+:HFH_HOLD_WORD_W] & {HFH_HOLD_WORD_W{g_mem_grant[m]}});
      mem_new_page = mem_new_page | (g_new_page[m] & g_mem_grant[m]);
      mem_link_valid = mem_link_valid | (g_link_valid[m] & g_mem_grant[m]);
      mem_link_page = mem_link_page |
          (g_link_page[m*HFH_PAGE_W+:HFH_PAGE_W] & {HFH_PAGE_W{g_mem_grant[m]}});
    end
  end

  // A new page is taken off the free count and linked behind the writer's last page.
  assign page_used = mem_we & mem_new_page;
  assign link_we = mem_we & mem_link_valid;
  assign link_waddr = mem_link_page;
  assign link_wdata = mem_addr[HFH_HOLD_WADDR_W-1:3];

  // MEMORY
  hfh_ram_sp #(
      .WIDTH (HFH_HOLD_WORD_W),
      .DEPTH (HFH_HOLD_WORDS),
      .ADDR_W(HFH_HOLD_WADDR_W)
  ) u_mem (
      .clk  (clk),
      .en   (mem_en),
      .we   (mem_we),
      .addr (mem_addr),
      .wdata(mem_wdata),
      .rdata(mem_rdata)
  );

endmodule
