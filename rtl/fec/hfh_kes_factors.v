// Forney factor of every position of a slow-path block, one position per cycle.

module hfh_kes_factors (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         clear,
    input  wire         start,
    input  wire [  5:0] block_last,     // n - 1
    input  wire [  7:0] block_b,
    input  wire [ 63:0] block_erase,
    input  wire [127:0] block_locator,
    output reg          done,
    output wire [511:0] factors
);

  `include "hfh_fec_defs.vh"

  localparam integer SYM_W = 8;
  localparam integer DEGREE = 16;
  localparam integer POS = HFH_FEC_POSITIONS;

  // Power of alpha for the constant multipliers
  function [7:0] alpha_power;
    input integer exponent;
    integer reduced;
    integer step;
    reg [8:0] power;
    begin
      reduced = exponent % 255;
      if (reduced < 0) begin
        reduced = reduced + 255;
      end
      power = 9'd1;
      for (step = 0; step < reduced; step = step + 1) begin
        power = power << 1;
        if (power[8]) begin
          power = power ^ 9'h11D;
        end
      end
      alpha_power = power[7:0];
    end
  endfunction

  // F0 TERMS OF THE CURRENT POSITION
  // The scan starts at p = n - 1, where y = 1, and each step multiplies term d by alpha^-d.
  reg     [SYM_W-1:0] term_q                                    [1:DEGREE];
  wire    [SYM_W-1:0] term_stepped                              [1:DEGREE];
  reg     [SYM_W-1:0] power_b_q;  // y^b of the current position
  reg     [SYM_W-1:0] step_b_q;  // alpha^-b
  wire    [SYM_W-1:0] power_b_stepped;
  wire    [SYM_W-1:0] step_b_table;
  reg     [      5:0] scan_pos_q;
  reg                 scan_active_q;
  reg     [SYM_W-1:0] full_sum;
  reg     [SYM_W-1:0] odd_sum;
  integer             d0;
  integer             d1;

  genvar gd;
  generate
    for (gd = 1; gd <= DEGREE; gd = gd + 1) begin : g_step
      hfh_gf_mul u_mul (
          .a(term_q[gd]),
          .b(alpha_power(-gd)),
          .p(term_stepped[gd])
      );
    end
  endgenerate

  hfh_gf_pow u_pow_step (
      .e(8'd255 - block_b),
      .p(step_b_table)
  );

  hfh_gf_mul u_mul_b (
      .a(power_b_q),
      .b(step_b_q),
      .p(power_b_stepped)
  );

  always @* begin
    full_sum = 8'd1;
    odd_sum  = 8'd0;
    for (d0 = 1; d0 <= DEGREE; d0 = d0 + 1) begin
      full_sum = full_sum ^ term_q[d0];
      if (d0 % 2 == 1) begin
        odd_sum = odd_sum ^ term_q[d0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_active_q <= 1'b0;
      scan_pos_q    <= 6'd0;
    end else if (clear) begin
      scan_active_q <= 1'b0;
    end else if (start) begin
      scan_active_q <= 1'b1;
      scan_pos_q    <= block_last;
    end else if (scan_active_q) begin
      scan_active_q <= (scan_pos_q != 6'd0);
      scan_pos_q    <= scan_pos_q - 6'd1;
    end
  end

  always @(posedge clk) begin
    if (start) begin
      for (d1 = 1; d1 <= DEGREE; d1 = d1 + 1) begin
        term_q[d1] <= block_locator[SYM_W*(d1-1)+:SYM_W];
      end
      power_b_q <= 8'd1;
      step_b_q  <= step_b_table;
    end else begin
      for (d1 = 1; d1 <= DEGREE; d1 = d1 + 1) begin
        term_q[d1] <= term_stepped[d1];
      end
      power_b_q <= power_b_stepped;
    end
  end

  // F1 DENOMINATOR
  // An erased position divides by y Lambda2'(y), any other position by Lambda2(y).
  reg             f1_valid_q;
  reg             f1_last_q;
  reg [      5:0] f1_pos_q;
  reg [SYM_W-1:0] f1_denominator_q;
  reg [SYM_W-1:0] f1_power_b_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f1_valid_q <= 1'b0;
      f1_last_q  <= 1'b0;
    end else if (clear || start) begin
      f1_valid_q <= 1'b0;
      f1_last_q  <= 1'b0;
    end else begin
      f1_valid_q <= scan_active_q;
      f1_last_q  <= scan_active_q && (scan_pos_q == 6'd0);
    end
  end

  always @(posedge clk) begin
    f1_pos_q         <= scan_pos_q;
    f1_denominator_q <= block_erase[scan_pos_q] ? odd_sum : full_sum;
    f1_power_b_q     <= power_b_q;
  end

  // F2 INVERSE
  wire [SYM_W-1:0] inverse;
  reg              f2_valid_q;
  reg              f2_last_q;
  reg  [      5:0] f2_pos_q;
  reg  [SYM_W-1:0] f2_inverse_q;
  reg  [SYM_W-1:0] f2_power_b_q;

  hfh_gf_inv u_inv (
      .a  (f1_denominator_q),
      .inv(inverse)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f2_valid_q <= 1'b0;
      f2_last_q  <= 1'b0;
    end else if (clear || start) begin
      f2_valid_q <= 1'b0;
      f2_last_q  <= 1'b0;
    end else begin
      f2_valid_q <= f1_valid_q;
      f2_last_q  <= f1_valid_q && f1_last_q;
    end
  end

  always @(posedge clk) begin
    f2_pos_q     <= f1_pos_q;
    f2_inverse_q <= inverse;
    f2_power_b_q <= f1_power_b_q;
  end

  // F3 FACTOR TABLE
  wire [SYM_W-1:0] factor;
  reg  [SYM_W-1:0] table_q[0:POS-1];

  hfh_gf_mul u_mul_factor (
      .a(f2_power_b_q),
      .b(f2_inverse_q),
      .p(factor)
  );

  always @(posedge clk) begin
    if (f2_valid_q) begin
      table_q[f2_pos_q] <= factor;
    end
  end

  genvar gp;
  generate
    for (gp = 0; gp < POS; gp = gp + 1) begin : g_table
      assign factors[SYM_W*gp+:SYM_W] = table_q[gp];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done <= 1'b0;
    end else if (clear || start) begin
      done <= 1'b0;
    end else if (f2_valid_q && f2_last_q) begin
      done <= 1'b1;
    end
  end

endmodule
