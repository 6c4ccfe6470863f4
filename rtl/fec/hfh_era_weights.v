// Forney weights of the erased data positions of one fast-path block, one position per cycle.

module hfh_era_weights (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         clear,
    input  wire         job_valid,
    output wire         job_ready,
    input  wire [  1:0] job_slot,
    input  wire [  6:0] job_n,
    input  wire [  6:0] job_k,
    input  wire [  7:0] job_b,
    input  wire [  4:0] job_e,
    input  wire [ 63:0] job_erase,
    input  wire [127:0] job_locator,
    output reg          wgt_valid,
    output reg  [  1:0] wgt_slot,
    output reg  [  5:0] wgt_pos,
    output reg  [127:0] wgt_data,
    output reg          done_valid,
    output reg  [  1:0] done_slot
);

  `include "hfh_defs.vh"
  `include "hfh_fec_defs.vh"

  localparam integer SYM_W = 8;
  localparam integer TERMS = HFH_SYN_PER_COL;  // weights and locator degree, 16
  localparam integer POS = HFH_FEC_POSITIONS;
  localparam integer STAGES = 7;  // W0 to W6
  localparam integer BANK_USERS = 4;  // tokens in W0 to W3 still read their job bank

  integer                   q0;
  integer                   q1;
  integer                   q2;
  integer                   q3;
  integer                   q4;
  integer                   q5;

  // JOB BANKS
  // Two banks let a job enter while the previous job's last positions still read theirs.
  reg     [        POS-1:0] issue_mask_q;
  reg                       issue_active_q;
  reg                       issue_empty_q;  // job without erased data positions
  reg                       issue_bank_q;
  reg     [            1:0] issue_slot_q;
  reg     [            6:0] bank_n_q                                            [       0:1];
  reg     [            7:0] bank_b_q                                            [       0:1];
  reg     [            4:0] bank_e_q                                            [       0:1];
  reg     [TERMS*SYM_W-1:0] bank_locator_q                                      [       0:1];

  reg     [     STAGES-1:0] stage_valid;
  reg     [     STAGES-1:0] stage_weight;  // token carries a position
  reg     [     STAGES-1:0] stage_last;
  reg     [     STAGES-1:0] stage_bank;
  reg     [            1:0] stage_slot                                          [0:STAGES-1];
  reg     [            5:0] stage_pos                                           [0:STAGES-1];

  wire                      next_bank;
  reg     [            1:0] bank_busy;
  wire                      job_take;
  wire    [        POS-1:0] data_mask;
  wire    [        POS-1:0] job_mask;
  wire    [            5:0] low_pos;
  wire    [        POS-1:0] mask_after;

  genvar gp;
  generate
    for (gp = 0; gp < POS; gp = gp + 1) begin : g_data_mask
      assign data_mask[gp] = (gp < job_k);
    end
  endgenerate

  always @* begin
    bank_busy = 2'b00;
    for (q0 = 0; q0 < BANK_USERS; q0 = q0 + 1) begin
      if (stage_valid[q0]) begin
        bank_busy[stage_bank[q0]] = 1'b1;
      end
    end
  end

  assign next_bank = !issue_bank_q;
  assign job_mask  = job_erase & data_mask;
  assign job_ready = !issue_active_q && !bank_busy[next_bank];
  assign job_take  = job_valid && job_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_mask_q   <= {POS{1'b0}};
      issue_active_q <= 1'b0;
      issue_empty_q  <= 1'b0;
      issue_bank_q   <= 1'b0;
      issue_slot_q   <= 2'd0;
    end else if (clear) begin
      issue_mask_q   <= {POS{1'b0}};
      issue_active_q <= 1'b0;
      issue_empty_q  <= 1'b0;
    end else if (job_take) begin
      issue_mask_q   <= job_mask;
      issue_active_q <= 1'b1;
      issue_empty_q  <= (job_mask == {POS{1'b0}});
      issue_bank_q   <= next_bank;
      issue_slot_q   <= job_slot;
    end else if (issue_active_q) begin
      issue_mask_q   <= mask_after;
      issue_active_q <= (mask_after != {POS{1'b0}});
      issue_empty_q  <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (job_take) begin
      bank_n_q[next_bank]       <= job_n;
      bank_b_q[next_bank]       <= job_b;
      bank_e_q[next_bank]       <= job_e;
      bank_locator_q[next_bank] <= job_locator;
    end
  end

  // TOKENS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid  <= {STAGES{1'b0}};
      stage_weight <= {STAGES{1'b0}};
      stage_last   <= {STAGES{1'b0}};
      stage_bank   <= {STAGES{1'b0}};
      for (q1 = 0; q1 < STAGES; q1 = q1 + 1) begin
        stage_slot[q1] <= 2'd0;
        stage_pos[q1]  <= 6'd0;
      end
    end else if (clear) begin
      stage_valid <= {STAGES{1'b0}};
    end else begin
      stage_valid[0]  <= issue_active_q;
      stage_weight[0] <= issue_active_q && !issue_empty_q;
      stage_last[0]   <= issue_active_q && (issue_empty_q || mask_after == {POS{1'b0}});
      stage_bank[0]   <= issue_bank_q;
      stage_slot[0]   <= issue_slot_q;
      stage_pos[0]    <= low_pos;
      for (q1 = 1; q1 < STAGES; q1 = q1 + 1) begin
        stage_valid[q1]  <= stage_valid[q1-1];
        stage_weight[q1] <= stage_weight[q1-1];
        stage_last[q1]   <= stage_last[q1-1];
        stage_bank[q1]   <= stage_bank[q1-1];
        stage_slot[q1]   <= stage_slot[q1-1];
        stage_pos[q1]    <= stage_pos[q1-1];
      end
    end
  end

  // W0 ISSUE AND EXPONENT OF Y
  // y = alpha^(p-n+1), and the 8-bit difference p - n wraps to p - n + 256 = p - n + 1 mod 255.
  reg [7:0] exp_w0;

  hfh_era_find_first #(
      .WIDTH  (POS),
      .INDEX_W(6)
  ) u_lowest (
      .bits (issue_mask_q),
      .index(low_pos)
  );

  assign mask_after = issue_mask_q & ~({{(POS - 1) {1'b0}}, 1'b1} << low_pos);

  always @(posedge clk) begin
    exp_w0 <= {2'b00, low_pos} - {1'b0, bank_n_q[issue_bank_q]};
  end

  // W1 EXPONENTS OF Y^D AND Y^B
  // d (p - n + 1) mod 255 folds the 12-bit product twice, and 255 reads as alpha^0.
  reg [7:0] exp_w1[1:TERMS];
  reg [15:0] exp_b_w1;
  wire [11:0] exp_wide[1:TERMS];
  wire [8:0] exp_fold[1:TERMS];

  genvar g1;
  generate
    for (g1 = 1; g1 <= TERMS; g1 = g1 + 1) begin : g_w1
      localparam [4:0] POWER = g1;
      assign exp_wide[g1] = exp_w0 * POWER;
      assign exp_fold[g1] = {1'b0, exp_wide[g1][7:0]} + {5'd0, exp_wide[g1][11:8]};
    end
  endgenerate

  always @(posedge clk) begin
    for (q2 = 1; q2 <= TERMS; q2 = q2 + 1) begin
      exp_w1[q2] <= exp_fold[q2][7:0] + {7'd0, exp_fold[q2][8]};
    end
    exp_b_w1 <= exp_w0 * bank_b_q[stage_bank[0]];
  end

  // W2 POWERS OF Y
  wire [ 7:0] power_table[1:TERMS];
  wire [ 8:0] fold_b;
  reg  [ 7:0] power_w2   [1:TERMS];
  reg  [ 7:0] exp_b_w2;

  genvar g2;
  generate
    for (g2 = 1; g2 <= TERMS; g2 = g2 + 1) begin : g_w2
      hfh_gf_pow u_pow (
          .e(exp_w1[g2]),
          .p(power_table[g2])
      );
    end
  endgenerate

  assign fold_b = {1'b0, exp_b_w1[7:0]} + {1'b0, exp_b_w1[15:8]};

  always @(posedge clk) begin
    for (q3 = 1; q3 <= TERMS; q3 = q3 + 1) begin
      power_w2[q3] <= power_table[q3];
    end
    exp_b_w2 <= fold_b[7:0] + {7'd0, fold_b[8]};
  end

  // W3 LOCATOR TERMS AND Y^B
  wire [SYM_W-1:0] term_product[  1:TERMS];
  wire [SYM_W-1:0] yb_table;
  reg  [SYM_W-1:0] term_w3     [  1:TERMS];
  reg  [SYM_W-1:0] power_w3    [1:TERMS-1];
  reg  [SYM_W-1:0] yb_w3;

  genvar g3;
  generate
    for (g3 = 1; g3 <= TERMS; g3 = g3 + 1) begin : g_w3
      hfh_gf_mul u_mul (
          .a(bank_locator_q[stage_bank[2]][SYM_W*(g3-1)+:SYM_W]),
          .b(power_w2[g3]),
          .p(term_product[g3])
      );
    end
  endgenerate

  hfh_gf_pow u_pow_yb (
      .e(exp_b_w2),
      .p(yb_table)
  );

  always @(posedge clk) begin
    for (q4 = 1; q4 <= TERMS; q4 = q4 + 1) begin
      term_w3[q4] <= term_product[q4];
    end
    for (q4 = 1; q4 < TERMS; q4 = q4 + 1) begin
      power_w3[q4] <= power_w2[q4];
    end
    yb_w3 <= yb_table;
  end

  // W4 DENOMINATOR, PARTIAL SUMS AND Y^(B+I)
  // Partial sum i keeps the terms t_d with d + i <= e - 1, and t_0 = 1.
  wire    [SYM_W-1:0] shift_product[1:TERMS-1];
  wire    [      4:0] token_e;
  reg     [SYM_W-1:0] odd_sum;
  reg     [SYM_W-1:0] partial      [0:TERMS-1];
  reg     [SYM_W-1:0] odd_w4;
  reg     [SYM_W-1:0] partial_w4   [0:TERMS-1];
  reg     [SYM_W-1:0] shift_w4     [0:TERMS-1];
  integer             i8;
  integer             d8;

  assign token_e = bank_e_q[stage_bank[3]];

  always @* begin
    odd_sum = 8'd0;
    for (d8 = 1; d8 < TERMS; d8 = d8 + 2) begin
      odd_sum = odd_sum ^ term_w3[d8];
    end
    for (i8 = 0; i8 < TERMS; i8 = i8 + 1) begin
      partial[i8] = (i8 < token_e) ? 8'd1 : 8'd0;
      for (d8 = 1; d8 < TERMS; d8 = d8 + 1) begin
        if (d8 + i8 < token_e) begin
          partial[i8] = partial[i8] ^ term_w3[d8];
        end
      end
    end
  end

  genvar g4;
  generate
    for (g4 = 1; g4 < TERMS; g4 = g4 + 1) begin : g_w4
      hfh_gf_mul u_mul (
          .a(power_w3[g4]),
          .b(yb_w3),
          .p(shift_product[g4])
      );
    end
  endgenerate

  always @(posedge clk) begin
    odd_w4      <= odd_sum;
    shift_w4[0] <= yb_w3;
    for (q5 = 1; q5 < TERMS; q5 = q5 + 1) begin
      shift_w4[q5] <= shift_product[q5];
    end
    for (q5 = 0; q5 < TERMS; q5 = q5 + 1) begin
      partial_w4[q5] <= partial[q5];
    end
  end

  // W5 INVERSE AND NUMERATORS
  wire [SYM_W-1:0] odd_inverse;
  wire [SYM_W-1:0] numerator_product[0:TERMS-1];
  reg  [SYM_W-1:0] inverse_w5;
  reg  [SYM_W-1:0] numerator_w5     [0:TERMS-1];

  hfh_gf_inv u_inv (
      .a  (odd_w4),
      .inv(odd_inverse)
  );

  genvar g5;
  generate
    for (g5 = 0; g5 < TERMS; g5 = g5 + 1) begin : g_w5
      hfh_gf_mul u_mul (
          .a(shift_w4[g5]),
          .b(partial_w4[g5]),
          .p(numerator_product[g5])
      );

      always @(posedge clk) begin
        numerator_w5[g5] <= numerator_product[g5];
      end
    end
  endgenerate

  always @(posedge clk) begin
    inverse_w5 <= odd_inverse;
  end

  // W6 WEIGHTS
  wire [TERMS*SYM_W-1:0] weight_flat;

  genvar g6;
  generate
    for (g6 = 0; g6 < TERMS; g6 = g6 + 1) begin : g_w6
      hfh_gf_mul u_mul (
          .a(numerator_w5[g6]),
          .b(inverse_w5),
          .p(weight_flat[SYM_W*g6+:SYM_W])
      );
    end
  endgenerate

  always @(posedge clk) begin
    wgt_data <= weight_flat;
    wgt_slot <= stage_slot[STAGES-2];
    wgt_pos  <= stage_pos[STAGES-2];
  end

  // OUTPUT EVENTS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wgt_valid  <= 1'b0;
      done_valid <= 1'b0;
      done_slot  <= 2'd0;
    end else if (clear) begin
      wgt_valid  <= 1'b0;
      done_valid <= 1'b0;
    end else begin
      wgt_valid  <= stage_valid[STAGES-2] && stage_weight[STAGES-2];
      done_valid <= stage_valid[STAGES-1] && stage_last[STAGES-1];
      done_slot  <= stage_slot[STAGES-1];
    end
  end

endmodule
