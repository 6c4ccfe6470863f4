// Chien search and Forney values for the two columns of a lane, four positions per cycle.

module hfh_kes_chien (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         clear,
    input  wire         go,
    input  wire [143:0] locators,     // Lambda1_j of column c at [72c + 8j +: 8]
    input  wire [255:0] evaluators,   // Omega_i of column c at [128c + 8i +: 8]
    input  wire [  9:0] lengths,      // L of column c at [5c +: 5]
    input  wire [  6:0] block_n,
    input  wire [  4:0] block_e,
    input  wire [  4:0] block_spare,  // n - k - e
    input  wire [ 63:0] block_erase,
    input  wire [511:0] factors,      // Forney factor of position p at [8p +: 8]
    output reg          done,
    output wire [255:0] results,      // rewritten column c at [128c +: 128]
    output wire [  1:0] fails
);

  `include "hfh_fec_defs.vh"

  localparam integer SYM_W = 8;
  localparam integer TAPS = 9;
  localparam integer SYNDROMES = 16;
  localparam integer BANKS = 4;  // positions per cycle
  localparam integer COLUMN_W = SYM_W * SYNDROMES;
  localparam integer LOCATOR_W = SYM_W * TAPS;
  localparam [4*7-1:0] BANK_INDEX = {7'd3, 7'd2, 7'd1, 7'd0};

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

  integer                 i0;
  integer                 i1;
  integer                 i2;
  integer                 m0;
  integer                 m1;
  integer                 m2;
  integer                 m3;
  integer                 m4;
  integer                 b;

  // SCAN STATE
  // Positions go from n - 1 down to 0, so the scan starts at y = 1 and steps by alpha^-4.
  reg     [LOCATOR_W-1:0] second_lambda_q;
  reg     [ COLUMN_W-1:0] second_omega_q;
  reg     [          4:0] length_q                      [          0:1];
  reg     [    SYM_W-1:0] lambda_term_q                 [     0:TAPS-1];
  reg     [    SYM_W-1:0] omega_term_q                  [0:SYNDROMES-1];
  wire    [    SYM_W-1:0] lambda_stepped                [     0:TAPS-1];
  wire    [    SYM_W-1:0] omega_stepped                 [0:SYNDROMES-1];
  reg     [          6:0] base_q;  // position of bank 0
  reg                     column_q;
  reg                     scan_q;
  wire                    group_last;

  assign group_last = (base_q < 7'd4);

  genvar gj;
  generate
    for (gj = 0; gj < TAPS; gj = gj + 1) begin : g_lambda_step
      hfh_gf_mul u_mul (
          .a(lambda_term_q[gj]),
          .b(alpha_power(-BANKS * gj)),
          .p(lambda_stepped[gj])
      );
    end
    for (gj = 0; gj < SYNDROMES; gj = gj + 1) begin : g_omega_step
      hfh_gf_mul u_mul (
          .a(omega_term_q[gj]),
          .b(alpha_power(-BANKS * gj)),
          .p(omega_stepped[gj])
      );
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_q      <= 1'b0;
      column_q    <= 1'b0;
      base_q      <= 7'd0;
      length_q[0] <= 5'd0;
      length_q[1] <= 5'd0;
    end else if (clear) begin
      scan_q   <= 1'b0;
      column_q <= 1'b0;
    end else if (go) begin
      scan_q      <= 1'b1;
      column_q    <= 1'b0;
      base_q      <= block_n - 7'd1;
      length_q[0] <= lengths[0+:5];
      length_q[1] <= lengths[5+:5];
    end else if (scan_q) begin
      if (!group_last) begin
        base_q <= base_q - 7'd4;
      end else if (!column_q) begin
        column_q <= 1'b1;
        base_q   <= block_n - 7'd1;
      end else begin
        scan_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (go) begin
      second_lambda_q <= locators[LOCATOR_W+:LOCATOR_W];
      second_omega_q  <= evaluators[COLUMN_W+:COLUMN_W];
      for (i0 = 0; i0 < TAPS; i0 = i0 + 1) begin
        lambda_term_q[i0] <= locators[SYM_W*i0+:SYM_W];
      end
      for (i0 = 0; i0 < SYNDROMES; i0 = i0 + 1) begin
        omega_term_q[i0] <= evaluators[SYM_W*i0+:SYM_W];
      end
    end else if (scan_q && group_last && !column_q) begin
      for (i0 = 0; i0 < TAPS; i0 = i0 + 1) begin
        lambda_term_q[i0] <= second_lambda_q[SYM_W*i0+:SYM_W];
      end
      for (i0 = 0; i0 < SYNDROMES; i0 = i0 + 1) begin
        omega_term_q[i0] <= second_omega_q[SYM_W*i0+:SYM_W];
      end
    end else begin
      for (i0 = 0; i0 < TAPS; i0 = i0 + 1) begin
        lambda_term_q[i0] <= lambda_stepped[i0];
      end
      for (i0 = 0; i0 < SYNDROMES; i0 = i0 + 1) begin
        omega_term_q[i0] <= omega_stepped[i0];
      end
    end
  end

  // C0 EVALUATION
  // Bank m sits at position base - m, that is alpha^-m past bank 0.
  wire [SYM_W-1:0] lambda_bank[0:BANKS-1][0:TAPS-1];
  wire [SYM_W-1:0] omega_bank[0:BANKS-1][0:SYNDROMES-1];
  reg [SYM_W-1:0] lambda_value[0:BANKS-1];
  reg [SYM_W-1:0] lambda_odd[0:BANKS-1];
  reg [SYM_W-1:0] omega_value[0:BANKS-1];

  genvar gm;
  genvar gk;
  generate
    for (gm = 0; gm < BANKS; gm = gm + 1) begin : g_bank
      for (gk = 0; gk < TAPS; gk = gk + 1) begin : g_lambda
        if (gm == 0) begin : g_direct
          assign lambda_bank[gm][gk] = lambda_term_q[gk];
        end else begin : g_scaled
          hfh_gf_mul u_mul (
              .a(lambda_term_q[gk]),
              .b(alpha_power(-gm * gk)),
              .p(lambda_bank[gm][gk])
          );
        end
      end
      for (gk = 0; gk < SYNDROMES; gk = gk + 1) begin : g_omega
        if (gm == 0) begin : g_direct
          assign omega_bank[gm][gk] = omega_term_q[gk];
        end else begin : g_scaled
          hfh_gf_mul u_mul (
              .a(omega_term_q[gk]),
              .b(alpha_power(-gm * gk)),
              .p(omega_bank[gm][gk])
          );
        end
      end
    end
  endgenerate

  always @* begin
    for (m0 = 0; m0 < BANKS; m0 = m0 + 1) begin
      lambda_value[m0] = {SYM_W{1'b0}};
      lambda_odd[m0]   = {SYM_W{1'b0}};
      omega_value[m0]  = {SYM_W{1'b0}};
      for (i1 = 0; i1 < TAPS; i1 = i1 + 1) begin
        lambda_value[m0] = lambda_value[m0] ^ lambda_bank[m0][i1];
        if (i1 % 2 == 1) begin
          lambda_odd[m0] = lambda_odd[m0] ^ lambda_bank[m0][i1];
        end
      end
      for (i1 = 0; i1 < SYNDROMES; i1 = i1 + 1) begin
        omega_value[m0] = omega_value[m0] ^ omega_bank[m0][i1];
      end
    end
  end

  reg             c0_valid_q;
  reg             c0_last_q;
  reg             c0_column_q;
  reg [BANKS-1:0] c0_present_q;
  reg [      5:0] c0_base_q;
  reg [SYM_W-1:0] c0_lambda_q  [0:BANKS-1];
  reg [SYM_W-1:0] c0_odd_q     [0:BANKS-1];
  reg [SYM_W-1:0] c0_omega_q   [0:BANKS-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c0_valid_q <= 1'b0;
      c0_last_q  <= 1'b0;
    end else if (clear || go) begin
      c0_valid_q <= 1'b0;
      c0_last_q  <= 1'b0;
    end else begin
      c0_valid_q <= scan_q;
      c0_last_q  <= scan_q && group_last;
    end
  end

  always @(posedge clk) begin
    c0_column_q <= column_q;
    c0_base_q   <= base_q[5:0];
    for (m1 = 0; m1 < BANKS; m1 = m1 + 1) begin
      c0_present_q[m1] <= (base_q >= BANK_INDEX[7*m1+:7]);
      c0_lambda_q[m1]  <= lambda_value[m1];
      c0_odd_q[m1]     <= lambda_odd[m1];
      c0_omega_q[m1]   <= omega_value[m1];
    end
  end

  // C1 ROOTS, DENOMINATOR INVERSE, NUMERATOR
  wire [SYM_W-1:0] denominator   [0:BANKS-1];
  wire [SYM_W-1:0] inverse       [0:BANKS-1];
  wire [SYM_W-1:0] numerator     [0:BANKS-1];
  wire [      5:0] bank_pos      [0:BANKS-1];

  reg              c1_valid_q;
  reg              c1_last_q;
  reg              c1_column_q;
  reg  [      5:0] c1_base_q;
  reg  [BANKS-1:0] c1_present_q;
  reg  [BANKS-1:0] c1_root_q;
  reg  [BANKS-1:0] c1_erased_q;
  reg  [SYM_W-1:0] c1_inverse_q  [0:BANKS-1];
  reg  [SYM_W-1:0] c1_numerator_q[0:BANKS-1];

  genvar gb;
  generate
    for (gb = 0; gb < BANKS; gb = gb + 1) begin : g_forney
      assign bank_pos[gb]    = c0_base_q - gb;
      assign denominator[gb] = block_erase[bank_pos[gb]] ? c0_lambda_q[gb] : c0_odd_q[gb];

      hfh_gf_inv u_inv (
          .a  (denominator[gb]),
          .inv(inverse[gb])
      );

      hfh_gf_mul u_mul (
          .a(c0_omega_q[gb]),
          .b(factors[SYM_W*bank_pos[gb]+:SYM_W]),
          .p(numerator[gb])
      );
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c1_valid_q <= 1'b0;
      c1_last_q  <= 1'b0;
    end else if (clear || go) begin
      c1_valid_q <= 1'b0;
      c1_last_q  <= 1'b0;
    end else begin
      c1_valid_q <= c0_valid_q;
      c1_last_q  <= c0_valid_q && c0_last_q;
    end
  end

  always @(posedge clk) begin
    c1_column_q  <= c0_column_q;
    c1_base_q    <= c0_base_q;
    c1_present_q <= c0_present_q;
    for (m2 = 0; m2 < BANKS; m2 = m2 + 1) begin
      c1_root_q[m2]      <= (c0_lambda_q[m2] == {SYM_W{1'b0}});
      c1_erased_q[m2]    <= block_erase[bank_pos[m2]];
      c1_inverse_q[m2]   <= inverse[m2];
      c1_numerator_q[m2] <= numerator[m2];
    end
  end

  // C2 VALUES
  wire [SYM_W-1:0] value        [0:BANKS-1];

  reg              c2_valid_q;
  reg              c2_last_q;
  reg              c2_column_q;
  reg  [      5:0] c2_base_q;
  reg  [BANKS-1:0] c2_present_q;
  reg  [BANKS-1:0] c2_root_q;
  reg  [BANKS-1:0] c2_erased_q;
  reg  [SYM_W-1:0] c2_value_q   [0:BANKS-1];

  generate
    for (gb = 0; gb < BANKS; gb = gb + 1) begin : g_value
      hfh_gf_mul u_mul (
          .a(c1_numerator_q[gb]),
          .b(c1_inverse_q[gb]),
          .p(value[gb])
      );
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c2_valid_q <= 1'b0;
      c2_last_q  <= 1'b0;
    end else if (clear || go) begin
      c2_valid_q <= 1'b0;
      c2_last_q  <= 1'b0;
    end else begin
      c2_valid_q <= c1_valid_q;
      c2_last_q  <= c1_valid_q && c1_last_q;
    end
  end

  always @(posedge clk) begin
    c2_column_q  <= c1_column_q;
    c2_base_q    <= c1_base_q;
    c2_present_q <= c1_present_q;
    c2_root_q    <= c1_root_q;
    c2_erased_q  <= c1_erased_q;
    for (m3 = 0; m3 < BANKS; m3 = m3 + 1) begin
      c2_value_q[m3] <= value[m3];
    end
  end

  // C3 PLACEMENT
  // Erasure values fill bytes e-1 down to 0 and error pairs fill pair L-1 down to 0,
  // because positions arrive in decreasing order.
  reg [COLUMN_W-1:0] bytes_q      [      0:1];
  reg [         4:0] erased_seen_q[      0:1];
  reg [         6:0] roots_seen_q [      0:1];
  reg [         1:0] bad_q;
  reg [         1:0] fail_q;

  reg [         4:0] length_now;
  reg [         4:0] erased_before[0:BANKS-1];
  reg [         6:0] roots_before [0:BANKS-1];
  reg [   BANKS-1:0] erased_hit;
  reg [   BANKS-1:0] root_hit;
  reg [   BANKS-1:0] pair_hit;
  reg [         4:0] erased_index [0:BANKS-1];
  reg [         5:0] pair_index   [0:BANKS-1];
  reg [COLUMN_W-1:0] bytes_next;
  reg [         5:0] bank_offset;
  reg [         5:0] byte_index;
  reg [         4:0] erased_total;
  reg [         6:0] roots_total;
  reg                bad_next;

  always @* begin
    length_now   = length_q[c2_column_q];
    erased_total = erased_seen_q[c2_column_q];
    roots_total  = roots_seen_q[c2_column_q];
    bad_next     = bad_q[c2_column_q];
    for (m4 = 0; m4 < BANKS; m4 = m4 + 1) begin
      erased_before[m4] = erased_total;
      roots_before[m4]  = roots_total;
      erased_hit[m4]    = c2_valid_q && c2_present_q[m4] && c2_erased_q[m4];
      root_hit[m4]      = c2_valid_q && c2_present_q[m4] && !c2_erased_q[m4] && c2_root_q[m4];
      if (erased_hit[m4] && c2_root_q[m4]) begin
        bad_next = 1'b1;
      end
      erased_total     = erased_total + {4'd0, erased_hit[m4]};
      roots_total      = roots_total + {6'd0, root_hit[m4]};
      erased_index[m4] = block_e - 5'd1 - erased_before[m4];
      pair_hit[m4]     = root_hit[m4] && (roots_before[m4] < {2'd0, length_now});
      pair_index[m4]   = {1'b0, block_e} + {length_now - 5'd1 - roots_before[m4][4:0], 1'b0};
    end

    bytes_next = bytes_q[c2_column_q];
    for (b = 0; b < SYNDROMES; b = b + 1) begin
      byte_index = b[5:0];
      for (m4 = 0; m4 < BANKS; m4 = m4 + 1) begin
        bank_offset = {1'b0, BANK_INDEX[7*m4+:5]};
        if (erased_hit[m4] && erased_before[m4] < block_e && erased_index[m4] == byte_index[4:0]) begin
          bytes_next[SYM_W*b+:SYM_W] = c2_value_q[m4];
        end
        if (pair_hit[m4] && pair_index[m4] == byte_index) begin
          bytes_next[SYM_W*b+:SYM_W] = HFH_FEC_PAIR_FLAG | {2'b00, c2_base_q[5:0] - bank_offset};
        end
        if (pair_hit[m4] && pair_index[m4] + 6'd1 == byte_index) begin
          bytes_next[SYM_W*b+:SYM_W] = c2_value_q[m4];
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bad_q  <= 2'b00;
      fail_q <= 2'b00;
      done   <= 1'b0;
      for (i2 = 0; i2 < 2; i2 = i2 + 1) begin
        erased_seen_q[i2] <= 5'd0;
        roots_seen_q[i2]  <= 7'd0;
      end
    end else if (clear) begin
      bad_q  <= 2'b00;
      fail_q <= 2'b00;
      done   <= 1'b0;
      for (i2 = 0; i2 < 2; i2 = i2 + 1) begin
        erased_seen_q[i2] <= 5'd0;
        roots_seen_q[i2]  <= 7'd0;
      end
    end else if (go) begin
      bad_q  <= 2'b00;
      fail_q <= 2'b00;
      done   <= 1'b0;
      for (i2 = 0; i2 < 2; i2 = i2 + 1) begin
        erased_seen_q[i2] <= 5'd0;
        roots_seen_q[i2]  <= 7'd0;
      end
    end else if (c2_valid_q) begin
      erased_seen_q[c2_column_q] <= erased_total;
      roots_seen_q[c2_column_q]  <= roots_total;
      bad_q[c2_column_q]         <= bad_next;
      if (c2_last_q) begin
        fail_q[c2_column_q] <= bad_next || (roots_total != {2'd0, length_now})
                               || ({length_now, 1'b0} > {1'b0, block_spare});
        if (c2_column_q) begin
          done <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (go) begin
      bytes_q[0] <= {COLUMN_W{1'b0}};
      bytes_q[1] <= {COLUMN_W{1'b0}};
    end else if (c2_valid_q) begin
      bytes_q[c2_column_q] <= bytes_next;
    end
  end

  assign results = {bytes_q[1], bytes_q[0]};
  assign fails   = fail_q;

endmodule
