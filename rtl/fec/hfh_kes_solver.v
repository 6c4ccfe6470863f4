// Inverse-free key-equation solver for the two columns of a lane, interleaved through two stages.

module hfh_kes_solver (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         clear,
    input  wire         go,
    input  wire [255:0] products,     // H of column c at [128c +: 128]
    input  wire [  4:0] block_e,
    input  wire [  4:0] block_spare,  // n - k - e, one iteration each
    input  wire [  4:0] block_nk,
    output reg          done,
    output wire [143:0] locators,     // Lambda1_j of column c at [72c + 8j +: 8]
    output wire [255:0] evaluators,   // Omega_i of column c at [128c + 8i +: 8]
    output wire [  9:0] lengths       // L of column c at [5c +: 5]
);

  localparam integer SYM_W = 8;
  localparam integer SYNDROMES = 16;
  localparam integer TAPS = 9;  // Lambda1 kept to degree 8
  localparam integer COLUMN_W = SYM_W * SYNDROMES;
  localparam integer LOCATOR_W = SYM_W * TAPS;

  // COLUMN STATE
  reg [COLUMN_W-1:0] h_q[0:1];
  reg [LOCATOR_W-1:0] lambda_q[0:1];
  reg [LOCATOR_W-SYM_W-1:0] previous_q[0:1];  // B, whose top term only shifts out
  reg [COLUMN_W-1:0] omega_q[0:1];
  reg [COLUMN_W-SYM_W-1:0] omega_prev_q[0:1];  // Omega_B, likewise
  reg [4:0] length_q[0:1];
  reg [SYM_W-1:0] gamma_q[0:1];

  reg [5:0] cycle_q;  // discrepancy of column cycle[0], iteration cycle[5:1]
  reg active_q;
  wire [5:0] cycle_last;
  reg [COLUMN_W-1:0] m_mask;
  integer i0;
  integer i1;
  integer i2;
  integer i3;

  assign cycle_last = {block_spare, 1'b0};

  always @* begin
    for (i0 = 0; i0 < SYNDROMES; i0 = i0 + 1) begin
      m_mask[SYM_W*i0+:SYM_W] = (i0 < block_nk) ? {SYM_W{1'b1}} : {SYM_W{1'b0}};
    end
  end

  // STAGE 1 DISCREPANCY
  // D = sum over j of Lambda_j H_(e+r-j). Lambda has degree at most r here, so no index
  // below e contributes, and an index below 0 reads as zero.
  wire                 first_column;
  wire [          4:0] first_iteration;
  wire [LOCATOR_W-1:0] first_lambda;
  wire [ COLUMN_W-1:0] first_h;
  reg  [    SYM_W-1:0] window          [0:TAPS-1];
  wire [    SYM_W-1:0] tap_product     [0:TAPS-1];
  reg  [    SYM_W-1:0] discrepancy;
  reg  [          5:0] tap_index;
  reg  [          5:0] tap_top;
  reg  [          5:0] tap;
  reg                  d_valid_q;
  reg                  d_column_q;
  reg  [          4:0] d_iteration_q;
  reg  [    SYM_W-1:0] d_value_q;

  assign first_column    = cycle_q[0];
  assign first_iteration = cycle_q[5:1];
  assign first_lambda    = first_column ? lambda_q[1] : lambda_q[0];
  assign first_h         = first_column ? h_q[1] : h_q[0];

  always @* begin
    tap_top = {1'b0, block_e} + {1'b0, first_iteration};
    for (i1 = 0; i1 < TAPS; i1 = i1 + 1) begin
      tap       = i1[5:0];
      tap_index = tap_top - tap;
      if (tap_top < tap || tap_index > 6'd15) begin
        window[i1] = {SYM_W{1'b0}};
      end else begin
        window[i1] = first_h[SYM_W*tap_index[3:0]+:SYM_W];
      end
    end
  end

  genvar gt;
  generate
    for (gt = 0; gt < TAPS; gt = gt + 1) begin : g_taps
      hfh_gf_mul u_mul (
          .a(first_lambda[SYM_W*gt+:SYM_W]),
          .b(window[gt]),
          .p(tap_product[gt])
      );
    end
  endgenerate

  always @* begin
    discrepancy = {SYM_W{1'b0}};
    for (i2 = 0; i2 < TAPS; i2 = i2 + 1) begin
      discrepancy = discrepancy ^ tap_product[i2];
    end
  end

  // STAGE 2 UPDATE
  // Lambda <- gamma Lambda + D x B and Omega likewise, so Omega stays Lambda H mod x^M.
  wire [      LOCATOR_W-1:0] second_lambda;
  wire [LOCATOR_W-SYM_W-1:0] second_previous;
  wire [       COLUMN_W-1:0] second_omega;
  wire [ COLUMN_W-SYM_W-1:0] second_omega_prev;
  wire [                4:0] second_length;
  wire [          SYM_W-1:0] second_gamma;
  wire [      LOCATOR_W-1:0] shifted_previous;
  wire [       COLUMN_W-1:0] shifted_omega_prev;
  wire [      LOCATOR_W-1:0] lambda_scaled;
  wire [      LOCATOR_W-1:0] lambda_added;
  wire [       COLUMN_W-1:0] omega_scaled;
  wire [       COLUMN_W-1:0] omega_added;
  wire [      LOCATOR_W-1:0] lambda_next;
  wire [       COLUMN_W-1:0] omega_next;
  wire                       swap;

  assign second_lambda      = d_column_q ? lambda_q[1] : lambda_q[0];
  assign second_previous    = d_column_q ? previous_q[1] : previous_q[0];
  assign second_omega       = d_column_q ? omega_q[1] : omega_q[0];
  assign second_omega_prev  = d_column_q ? omega_prev_q[1] : omega_prev_q[0];
  assign second_length      = d_column_q ? length_q[1] : length_q[0];
  assign second_gamma       = d_column_q ? gamma_q[1] : gamma_q[0];

  assign shifted_previous   = {second_previous, {SYM_W{1'b0}}};
  assign shifted_omega_prev = {second_omega_prev, {SYM_W{1'b0}}} & m_mask;

  genvar gl;
  generate
    for (gl = 0; gl < TAPS; gl = gl + 1) begin : g_lambda
      hfh_gf_mul u_mul_gamma (
          .a(second_gamma),
          .b(second_lambda[SYM_W*gl+:SYM_W]),
          .p(lambda_scaled[SYM_W*gl+:SYM_W])
      );
      if (gl == 0) begin : g_constant
        assign lambda_added[SYM_W*gl+:SYM_W] = {SYM_W{1'b0}};
      end else begin : g_shifted
        hfh_gf_mul u_mul_d (
            .a(d_value_q),
            .b(shifted_previous[SYM_W*gl+:SYM_W]),
            .p(lambda_added[SYM_W*gl+:SYM_W])
        );
      end
    end
  endgenerate

  genvar gw;
  generate
    for (gw = 0; gw < SYNDROMES; gw = gw + 1) begin : g_omega
      hfh_gf_mul u_mul_gamma (
          .a(second_gamma),
          .b(second_omega[SYM_W*gw+:SYM_W]),
          .p(omega_scaled[SYM_W*gw+:SYM_W])
      );
      if (gw == 0) begin : g_constant
        assign omega_added[SYM_W*gw+:SYM_W] = {SYM_W{1'b0}};
      end else begin : g_shifted
        hfh_gf_mul u_mul_d (
            .a(d_value_q),
            .b(shifted_omega_prev[SYM_W*gw+:SYM_W]),
            .p(omega_added[SYM_W*gw+:SYM_W])
        );
      end
    end
  endgenerate

  assign lambda_next = lambda_scaled ^ lambda_added;
  assign omega_next = (omega_scaled ^ omega_added) & m_mask;
  assign swap = (d_value_q != {SYM_W{1'b0}}) && ({second_length, 1'b0} <= {1'b0, d_iteration_q});

  // SEQUENCE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q      <= 1'b0;
      cycle_q       <= 6'd0;
      d_valid_q     <= 1'b0;
      d_column_q    <= 1'b0;
      d_iteration_q <= 5'd0;
      done          <= 1'b0;
    end else if (clear) begin
      active_q  <= 1'b0;
      cycle_q   <= 6'd0;
      d_valid_q <= 1'b0;
      done      <= 1'b0;
    end else if (go) begin
      active_q  <= (block_spare != 5'd0);
      cycle_q   <= 6'd0;
      d_valid_q <= 1'b0;
      done      <= (block_spare == 5'd0);
    end else begin
      d_valid_q     <= active_q;
      d_column_q    <= first_column;
      d_iteration_q <= first_iteration;
      if (active_q) begin
        cycle_q  <= cycle_q + 6'd1;
        active_q <= (cycle_q + 6'd1 != cycle_last);
      end
      if (d_valid_q && !active_q) begin
        done <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    d_value_q <= discrepancy;
  end

  // COLUMN REGISTERS
  always @(posedge clk) begin
    if (go) begin
      for (i3 = 0; i3 < 2; i3 = i3 + 1) begin
        h_q[i3]          <= products[COLUMN_W*i3+:COLUMN_W];
        lambda_q[i3]     <= {{(LOCATOR_W - SYM_W) {1'b0}}, 8'd1};
        previous_q[i3]   <= {{(LOCATOR_W - 2 * SYM_W) {1'b0}}, 8'd1};
        omega_q[i3]      <= products[COLUMN_W*i3+:COLUMN_W];
        omega_prev_q[i3] <= products[COLUMN_W*i3+:COLUMN_W-SYM_W];
        length_q[i3]     <= 5'd0;
        gamma_q[i3]      <= 8'd1;
      end
    end else if (d_valid_q) begin
      lambda_q[d_column_q] <= lambda_next;
      omega_q[d_column_q]  <= omega_next;
      if (swap) begin
        previous_q[d_column_q]   <= second_lambda[LOCATOR_W-SYM_W-1:0];
        omega_prev_q[d_column_q] <= second_omega[COLUMN_W-SYM_W-1:0];
        length_q[d_column_q]     <= d_iteration_q + 5'd1 - second_length;
        gamma_q[d_column_q]      <= d_value_q;
      end else begin
        previous_q[d_column_q]   <= shifted_previous[LOCATOR_W-SYM_W-1:0];
        omega_prev_q[d_column_q] <= shifted_omega_prev[COLUMN_W-SYM_W-1:0];
      end
    end
  end

  assign locators   = {lambda_q[1], lambda_q[0]};
  assign evaluators = {omega_q[1], omega_q[0]};
  assign lengths    = {length_q[1], length_q[0]};

endmodule
