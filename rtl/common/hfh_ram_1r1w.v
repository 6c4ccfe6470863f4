// RAM wrapper with one write port and one registered read port.

module hfh_ram_1r1w #(
    parameter integer WIDTH      = 32,
    parameter integer DEPTH      = 64,
    parameter integer ADDR_W     = ceil_log2(DEPTH),
    parameter integer MACRO_KIND = 0,                 // 0 picks the cheapest macro
    parameter integer SHORT_LAST = 0                  // 1: short last row in 64-word tiles
) (
    input  wire              clk,
    input  wire              we,
    input  wire [ADDR_W-1:0] waddr,
    input  wire [ WIDTH-1:0] wdata,
    input  wire              re,
    input  wire [ADDR_W-1:0] raddr,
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
  // Kinds: 1 fakeregfile_128x64, 2 fakeregfile_64x64, 3 fakeregfile_32x46.
  // Area is in units of 0.1 um^2 from the PDK's liberty files.
  localparam integer KINDS = 3;
  localparam integer TILE_OVERHEAD = 1000;  // halo and output mux per macro

  function integer kind_depth;
    input integer kind;
    begin
      case (kind)
        1: kind_depth = 128;
        2: kind_depth = 64;
        default: kind_depth = 32;
      endcase
    end
  endfunction

  function integer kind_width;
    input integer kind;
    begin
      case (kind)
        1: kind_width = 64;
        2: kind_width = 64;
        default: kind_width = 46;
      endcase
    end
  endfunction

  function integer kind_area;
    input integer kind;
    begin
      case (kind)
        1: kind_area = 2752;
        2: kind_area = 2293;
        default: kind_area = 824;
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
        if (we) begin
          mem[waddr] <= wdata;
        end
      end

      always @(posedge clk) begin
        if (re) begin
          rdata_q <= mem[raddr];
        end
      end

      assign rdata = rdata_q;

    end else begin : g_macro

      localparam integer KIND = (MACRO_KIND != 0) ? MACRO_KIND : cheapest_kind(1);
      localparam integer M_DEPTH = kind_depth(KIND);
      localparam integer M_WIDTH = kind_width(KIND);
      localparam integer M_ADDR_W = ceil_log2(M_DEPTH);
      localparam integer ROWS = (DEPTH + M_DEPTH - 1) / M_DEPTH;
      // A last row of 64 words or fewer under 128-word tiles can take 64-word tiles of the
      // same width, which keeps the column pitch and saves a sixth of the row's area.
      localparam integer LAST_DEPTH = DEPTH - (ROWS - 1) * M_DEPTH;
      localparam integer SHORT_DEPTH = kind_depth(2);
      localparam integer SHORT_ROW =
          (SHORT_LAST != 0 && KIND == 1 && ROWS > 1 && LAST_DEPTH <= SHORT_DEPTH) ? 1 : 0;
      localparam integer COLS = (WIDTH + M_WIDTH - 1) / M_WIDTH;
      localparam integer PAD_W = COLS * M_WIDTH;
      localparam integer ROW_W = (ADDR_W > M_ADDR_W) ? ADDR_W - M_ADDR_W : 1;

      wire [M_ADDR_W-1:0] macro_waddr;
      wire [M_ADDR_W-1:0] macro_raddr;
      wire [   ROW_W-1:0] write_row;
      wire [   ROW_W-1:0] read_row;
      wire [   PAD_W-1:0] wdata_pad;
      wire [   PAD_W-1:0] wmask;
      wire [ROWS*PAD_W-1:0] row_rdata;
      reg  [   ROW_W-1:0] read_row_q;
      reg  [   PAD_W-1:0] rdata_pad;

      assign wmask = {PAD_W{1'b1}};

      // ADDRESS SPLIT
      if (ADDR_W > M_ADDR_W) begin : g_rows
        assign macro_waddr = waddr[M_ADDR_W-1:0];
        assign macro_raddr = raddr[M_ADDR_W-1:0];
        assign write_row   = waddr[ADDR_W-1:M_ADDR_W];
        assign read_row    = raddr[ADDR_W-1:M_ADDR_W];
      end else if (ADDR_W == M_ADDR_W) begin : g_one_row_full
        assign macro_waddr = waddr;
        assign macro_raddr = raddr;
        assign write_row   = 1'b0;
        assign read_row    = 1'b0;
      end else begin : g_one_row
        assign macro_waddr = {{(M_ADDR_W - ADDR_W) {1'b0}}, waddr};
        assign macro_raddr = {{(M_ADDR_W - ADDR_W) {1'b0}}, raddr};
        assign write_row   = 1'b0;
        assign read_row    = 1'b0;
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
        localparam integer SHORT = (SHORT_ROW != 0 && r == ROWS - 1) ? 1 : 0;
        wire tile_wen;
        wire tile_ren;

        assign tile_wen = we & (write_row == ROW_ID);
        assign tile_ren = re & (read_row == ROW_ID);

        for (c = 0; c < COLS; c = c + 1) begin : g_col
          if (KIND == 1 && SHORT == 0) begin : g_128x64
            fakeregfile_128x64 u_macro (
                .wclk     (clk),
                .rclk     (clk),
                .wen_in   (tile_wen),
                .waddr_in (macro_waddr),
                .wdata_in (wdata_pad[c*M_WIDTH+:M_WIDTH]),
                .wmask_in (wmask[c*M_WIDTH+:M_WIDTH]),
                .ren_in   (tile_ren),
                .raddr_in (macro_raddr),
                .rdata_out(row_rdata[r*PAD_W+c*M_WIDTH+:M_WIDTH])
            );
          end else if (KIND == 2 || SHORT != 0) begin : g_64x64
            fakeregfile_64x64 u_macro (
                .wclk     (clk),
                .rclk     (clk),
                .wen_in   (tile_wen),
                .waddr_in (macro_waddr[5:0]),
                .wdata_in (wdata_pad[c*M_WIDTH+:M_WIDTH]),
                .wmask_in (wmask[c*M_WIDTH+:M_WIDTH]),
                .ren_in   (tile_ren),
                .raddr_in (macro_raddr[5:0]),
                .rdata_out(row_rdata[r*PAD_W+c*M_WIDTH+:M_WIDTH])
            );
          end else begin : g_32x46
            fakeregfile_32x46 u_macro (
                .wclk     (clk),
                .rclk     (clk),
                .wen_in   (tile_wen),
                .waddr_in (macro_waddr),
                .wdata_in (wdata_pad[c*M_WIDTH+:M_WIDTH]),
                .wmask_in (wmask[c*M_WIDTH+:M_WIDTH]),
                .ren_in   (tile_ren),
                .raddr_in (macro_raddr),
                .rdata_out(row_rdata[r*PAD_W+c*M_WIDTH+:M_WIDTH])
            );
          end
        end
      end

      // OUTPUT MUX
      // The row of the last read is registered, so only an AND-OR level follows the macros.
      always @(posedge clk) begin
        if (re) begin
          read_row_q <= read_row;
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
