// Time counter of the register unit, with the latched high word.

module hfh_csr_time (
    clk,
    rst_n,
    wr_time_inc,
    wr_time_lo,
    wr_time_hi,
    wr_data,
    rd_time_lo,
    time_inc,
    time_count,
    time_hi_latch
);

  `include "hfh_defs.vh"
  `include "hfh_regs.vh"

  localparam WORD_W = 32;

  input wire clk;
  input wire rst_n;
  input wire wr_time_inc;
  input wire wr_time_lo;
  input wire wr_time_hi;
  input wire [WORD_W-1:0] wr_data;
  input wire rd_time_lo;  // setup phase of a TIME_LO read
  output wire [WORD_W-1:0] time_inc;
  output wire [HFH_TS_W-1:0] time_count;
  output wire [WORD_W-1:0] time_hi_latch;

  // TIME COUNTER
  // The upper word is a carry-select increment, so the 64-bit add costs one
  // 32-bit adder delay.
  reg [WORD_W-1:0] time_inc_q;
  reg [HFH_TS_W-1:0] time_q;
  reg [WORD_W-1:0] time_lo_load_q;
  reg [WORD_W-1:0] time_hi_latch_q;
  wire [WORD_W:0] time_lo_sum = {1'b0, time_q[WORD_W-1:0]} + {1'b0, time_inc_q};
  wire [WORD_W-1:0] time_hi_inc = time_q[HFH_TS_W-1:WORD_W] + 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_inc_q      <= HFH_TIME_INC_RESET;
      time_q          <= {HFH_TS_W{1'b0}};
      time_lo_load_q  <= {WORD_W{1'b0}};
      time_hi_latch_q <= {WORD_W{1'b0}};
    end else begin
      if (wr_time_inc) begin
        time_inc_q <= wr_data;
      end
      if (wr_time_lo) begin
        time_lo_load_q <= wr_data;
      end
      if (wr_time_hi) begin
        time_q <= {wr_data, time_lo_load_q};
      end else begin
        time_q <= {
          time_lo_sum[WORD_W] ? time_hi_inc : time_q[HFH_TS_W-1:WORD_W], time_lo_sum[WORD_W-1:0]
        };
      end
      if (rd_time_lo) begin
        time_hi_latch_q <= time_q[HFH_TS_W-1:WORD_W];
      end
    end
  end

  assign time_inc      = time_inc_q;
  assign time_count    = time_q;
  assign time_hi_latch = time_hi_latch_q;

endmodule
