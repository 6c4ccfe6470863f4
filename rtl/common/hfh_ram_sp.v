// Single-port RAM wrapper with a registered read port.

module hfh_ram_sp #(
    parameter integer WIDTH      = 32,
    parameter integer DEPTH      = 256,
    parameter integer ADDR_W     = ceil_log2(DEPTH),
    parameter integer MACRO_KIND = 0                  // 0 picks the cheapest macro
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output wire [ WIDTH-1:0] rdata
);

  function integer ceil_log2;
    input integer value;
    integer shifted;
    begin
      ceil_log2 = 0;
      shifted   = value - 1;
      while (shifted > 0) begin
        ceil_log2 = ceil_log2 + 1;
        shifted   = shifted >> 1;
      end
    end
  endfunction

  // MACRO TABLE
  // Kinds: 1 fakeram7_256x256, 2 fakeram7_64x256, 3 fakeram_256x128, 4 fakeram_256x64,
  // 5 fakeram7_2048x39. Area is in units of 0.1 um^2 from the PDK's liberty files.
  localparam integer KINDS = 5;
  localparam integer TILE_OVERHEAD = 1000;  // halo and output mux per macro

  function integer kind_depth;
    input integer kind;
    begin
      case (kind)
        1: kind_depth = 256;
        2: kind_depth = 64;
        3: kind_depth = 256;
        4: kind_depth = 256;
        default: kind_depth = 2048;
      endcase
    end
  endfunction

  function integer kind_width;
    input integer kind;
    begin
      case (kind)
        1: kind_width = 256;
        2: kind_width = 256;
        3: kind_width = 128;
        4: kind_width = 64;
        default: kind_width = 39;
      endcase
    end
  endfunction

  function integer kind_area;
    input integer kind;
    begin
      case (kind)
        1: kind_area = 27519;
        2: kind_area = 15174;
        3: kind_area = 13759;
        4: kind_area = 6880;
        default: kind_area = 33539;
      endcase
    end
  endfunction

  function integer kind_tiles;
    input integer kind;
    begin
      kind_tiles = ((DEPTH + kind_depth(kind) - 1) / kind_depth(kind)) *
          ((WIDTH + kind_width(kind) - 1) / kind_width(kind));
    end
  endfunction

  function integer cheapest_kind;
    input integer first_kind;
    integer kind;
    integer cost;
    integer best_cost;
    begin
      cheapest_kind = first_kind;
      best_cost = kind_tiles(first_kind) * (kind_area(first_kind) + TILE_OVERHEAD);
      for (kind = first_kind + 1; kind <= KINDS; kind = kind + 1) begin
        cost = kind_tiles(kind) * (kind_area(kind) + TILE_OVERHEAD);
        if (cost < best_cost) begin
          cheapest_kind = kind;
          best_cost = cost;
        end
      end
    end
  endfunction

`ifdef HFH_ASAP7_MACROS
  localparam integer MACRO_MIN_BITS = 4096;
  localparam integer USE_MACRO = (WIDTH * DEPTH > MACRO_MIN_BITS) ? 1 : 0;
`else
  localparam integer USE_MACRO = 0;
`endif

  generate
    if (USE_MACRO == 0) begin : g_array

      // BEHAVIORAL ARRAY
      reg [WIDTH-1:0] mem     [0:DEPTH-1];
      reg [WIDTH-1:0] rdata_q;

      always @(posedge clk) begin
        if (en) begin
          if (we) begin
            mem[addr] <= wdata;
          end else begin
            rdata_q <= mem[addr];
          end
        end
      end

      assign rdata = rdata_q;

    end else begin : g_macro

      localparam integer KIND = (MACRO_KIND != 0) ? MACRO_KIND : cheapest_kind(1);
      localparam integer M_DEPTH = kind_depth(KIND);
      localparam integer M_WIDTH = kind_width(KIND);
      localparam integer M_ADDR_W = ceil_log2(M_DEPTH);
      localparam integer ROWS = (DEPTH + M_DEPTH - 1) / M_DEPTH;
      localparam integer COLS = (WIDTH + M_WIDTH - 1) / M_WIDTH;
      localparam integer PAD_W = COLS * M_WIDTH;
      localparam integer ROW_W = (ADDR_W > M_ADDR_W) ? ADDR_W - M_ADDR_W : 1;

      wire [M_ADDR_W-1:0] macro_addr;
      wire [   ROW_W-1:0] row;
      wire [   PAD_W-1:0] wdata_pad;
      wire [ROWS*PAD_W-1:0] row_rdata;
      reg  [   ROW_W-1:0] read_row_q;
      reg  [   PAD_W-1:0] rdata_pad;

      // ADDRESS SPLIT
      if (ADDR_W > M_ADDR_W) begin : g_rows
        assign macro_addr = addr[M_ADDR_W-1:0];
        assign row        = addr[ADDR_W-1:M_ADDR_W];
      end else if (ADDR_W == M_ADDR_W) begin : g_one_row_full
        assign macro_addr = addr;
        assign row        = 1'b0;
      end else begin : g_one_row
        assign macro_addr = {{(M_ADDR_W - ADDR_W) {1'b0}}, addr};
        assign row        = 1'b0;
      end

      if (PAD_W > WIDTH) begin : g_pad
        wire unused_rdata_pad;
        assign wdata_pad        = {{(PAD_W - WIDTH) {1'b0}}, wdata};
        assign unused_rdata_pad = ^rdata_pad[PAD_W-1:WIDTH];
      end else begin : g_no_pad
        assign wdata_pad = wdata;
      end

      // TILES
      genvar r;
      genvar c;
      for (r = 0; r < ROWS; r = r + 1) begin : g_row
        localparam [ROW_W-1:0] ROW_ID = r;
        wire tile_ce;

        assign tile_ce = en & (row == ROW_ID);

        for (c = 0; c < COLS; c = c + 1) begin : g_col
          if (KIND == 1) begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk),
                .ce_in  (tile_ce),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (wdata_pad[c*M_WIDTH+:M_WIDTH]),
                .rd_out (row_rdata[r*PAD_W+c*M_WIDTH+:M_WIDTH])
            );
          end else if (KIND == 2) begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk    (clk),
                .ce_in  (tile_ce),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (wdata_pad[c*M_WIDTH+:M_WIDTH]),
                .rd_out (row_rdata[r*PAD_W+c*M_WIDTH+:M_WIDTH])
            );
          end else if (KIND == 3) begin : g_256x128
            fakeram_256x128 u_macro (
                .clk    (clk),
                .ce_in  (tile_ce),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (wdata_pad[c*M_WIDTH+:M_WIDTH]),
                .rd_out (row_rdata[r*PAD_W+c*M_WIDTH+:M_WIDTH])
            );
          end else if (KIND == 4) begin : g_256x64
            fakeram_256x64 u_macro (
                .clk    (clk),
                .ce_in  (tile_ce),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (wdata_pad[c*M_WIDTH+:M_WIDTH]),
                .rd_out (row_rdata[r*PAD_W+c*M_WIDTH+:M_WIDTH])
            );
          end else begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (tile_ce),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (wdata_pad[c*M_WIDTH+:M_WIDTH]),
                .rd_out (row_rdata[r*PAD_W+c*M_WIDTH+:M_WIDTH])
            );
          end
        end
      end

      // OUTPUT MUX
      // The row of the last read is registered, so only an AND-OR level follows the macros.
      always @(posedge clk) begin
        if (en & ~we) begin
          read_row_q <= row;
        end
      end

      integer i;
      always @* begin
        rdata_pad = {PAD_W{1'b0}};
        for (i = 0; i < ROWS; i = i + 1) begin
          rdata_pad = rdata_pad | (row_rdata[i*PAD_W+:PAD_W] & {PAD_W{read_row_q == i[ROW_W-1:0]}});
        end
      end

      assign rdata = rdata_pad[WIDTH-1:0];

    end
  endgenerate

endmodule
