// Event counter bank of the register file, receiver and block counters.

module hfh_csr_counters (
    clk,
    rst_n,
    count_clear,
    rx_event,
    am_event,
    fx_event,
    rd_block,
    rd_fx,
    rd_line,
    rd_index,
    rd_data
);

  `include "hfh_defs.vh"
  `include "hfh_regs.vh"

  input wire clk;
  input wire rst_n;
  input wire count_clear;
  input wire [HFH_LINES*HFH_RX_EV_N-1:0] rx_event;
  input wire [HFH_AM_EV_N*HFH_EV_CNT_W-1:0] am_event;
  input wire [HFH_FX_EV_N*HFH_EV_CNT_W-1:0] fx_event;
  input wire rd_block;
  input wire rd_fx;
  input wire [HFH_LINE_W-1:0] rd_line;
  input wire [3:0] rd_index;
  output reg [31:0] rd_data;

  localparam COUNT_W = 32;
  localparam LINE_COUNTERS = HFH_LINES * HFH_LINE_CNT_N;

  // EVENT AND CLEAR REGISTERS
  // Events and the clear strobe are both delayed one cycle, so an event in the
  // cycle of the clear write still meets the clear and is lost.
  reg [   HFH_LINES*HFH_RX_EV_N-1:0] rx_event_q;
  reg [HFH_AM_EV_N*HFH_EV_CNT_W-1:0] am_event_q;
  reg [HFH_FX_EV_N*HFH_EV_CNT_W-1:0] fx_event_q;
  reg                                clear_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_event_q <= {HFH_LINES * HFH_RX_EV_N{1'b0}};
      am_event_q <= {HFH_AM_EV_N * HFH_EV_CNT_W{1'b0}};
      fx_event_q <= {HFH_FX_EV_N * HFH_EV_CNT_W{1'b0}};
      clear_q    <= 1'b0;
    end else begin
      rx_event_q <= rx_event;
      am_event_q <= am_event;
      fx_event_q <= fx_event;
      clear_q    <= count_clear;
    end
  end

  // RECEIVER COUNTERS
  reg [LINE_COUNTERS*COUNT_W-1:0] line_count_q;

  genvar gi;
  generate
    for (gi = 0; gi < LINE_COUNTERS; gi = gi + 1) begin : g_line
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          line_count_q[gi*COUNT_W+:COUNT_W] <= {COUNT_W{1'b0}};
        end else if (clear_q) begin
          line_count_q[gi*COUNT_W+:COUNT_W] <= {COUNT_W{1'b0}};
        end else if (rx_event_q[gi]) begin
          line_count_q[gi*COUNT_W+:COUNT_W] <= line_count_q[gi*COUNT_W+:COUNT_W] + 1'b1;
        end
      end
    end
  endgenerate

  // BLOCK COUNTERS
  reg [HFH_BLOCK_CNT_N*COUNT_W-1:0] block_count_q;

  generate
    for (gi = 0; gi < HFH_BLOCK_CNT_N; gi = gi + 1) begin : g_block
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          block_count_q[gi*COUNT_W+:COUNT_W] <= {COUNT_W{1'b0}};
        end else if (clear_q) begin
          block_count_q[gi*COUNT_W+:COUNT_W] <= {COUNT_W{1'b0}};
        end else begin
          block_count_q[gi*COUNT_W+:COUNT_W] <= block_count_q[gi*COUNT_W+:COUNT_W] +
              {{COUNT_W - HFH_EV_CNT_W{1'b0}}, am_event_q[gi*HFH_EV_CNT_W+:HFH_EV_CNT_W]};
        end
      end
    end
  endgenerate

  // FEC, HOLD, GAP AND REQUEST COUNTERS
  reg [HFH_FX_CNT_N*COUNT_W-1:0] fx_count_q;

  generate
    for (gi = 0; gi < HFH_FX_CNT_N; gi = gi + 1) begin : g_fx
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          fx_count_q[gi*COUNT_W+:COUNT_W] <= {COUNT_W{1'b0}};
        end else if (clear_q) begin
          fx_count_q[gi*COUNT_W+:COUNT_W] <= {COUNT_W{1'b0}};
        end else begin
          fx_count_q[gi*COUNT_W+:COUNT_W] <= fx_count_q[gi*COUNT_W+:COUNT_W] +
              {{COUNT_W - HFH_EV_CNT_W{1'b0}}, fx_event_q[gi*HFH_EV_CNT_W+:HFH_EV_CNT_W]};
        end
      end
    end
  endgenerate

  // READ PORT
  // A counter read in the cycle after a clear write reads 0, because the
  // counters only take the clear at the end of that cycle.
  wire [5:0] line_slot = rd_line * HFH_LINE_CNT_N[5:0] + {2'b00, rd_index};

  always @* begin
    rd_data = {COUNT_W{1'b0}};
    if (!clear_q) begin
      if (rd_block && rd_fx) begin
        if (rd_index < HFH_FX_CNT_N) begin
          rd_data = fx_count_q[rd_index*COUNT_W+:COUNT_W];
        end
      end else if (rd_block) begin
        if (rd_index < HFH_BLOCK_CNT_N) begin
          rd_data = block_count_q[rd_index*COUNT_W+:COUNT_W];
        end
      end else if (rd_index < HFH_LINE_CNT_N) begin
        rd_data = line_count_q[line_slot*COUNT_W+:COUNT_W];
      end
    end
  end

endmodule
