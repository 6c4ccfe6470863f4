// Erasure locator of every FEC job, with Forney weights on the fast path.

module hfh_era (
    clk,
    rst_n,
    clear,
    syn_job_valid,
    syn_job_slot,
    syn_job_data,
    era_fix_wgt_valid,
    era_fix_wgt_slot,
    era_fix_wgt_pos,
    era_fix_wgt_data,
    era_fix_done_valid,
    era_fix_done_slot,
    era_kes_valid,
    kes_era_ready,
    era_kes_slot,
    era_kes_n,
    era_kes_k,
    era_kes_b,
    era_kes_e,
    era_kes_erase,
    era_kes_locator,
    era_idle
);

  `include "hfh_defs.vh"
  `include "hfh_fec_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire syn_job_valid;
  input wire [1:0] syn_job_slot;
  input wire [HFH_FEC_JOB_W-1:0] syn_job_data;
  output wire era_fix_wgt_valid;
  output wire [1:0] era_fix_wgt_slot;
  output wire [5:0] era_fix_wgt_pos;
  output wire [127:0] era_fix_wgt_data;
  output wire era_fix_done_valid;
  output wire [1:0] era_fix_done_slot;
  output reg era_kes_valid;
  input wire kes_era_ready;
  output reg [1:0] era_kes_slot;
  output reg [6:0] era_kes_n;
  output reg [6:0] era_kes_k;
  output reg [7:0] era_kes_b;
  output reg [4:0] era_kes_e;
  output reg [63:0] era_kes_erase;
  output reg [127:0] era_kes_locator;
  output reg era_idle;

  localparam integer SYM_W = 8;
  localparam integer DEGREE = HFH_SYN_PER_COL;  // largest locator degree
  localparam integer POS = HFH_FEC_POSITIONS;

  localparam [1:0] LOC_IDLE = 2'd0;
  localparam [1:0] LOC_BUILD = 2'd1;
  localparam [1:0] LOC_DONE = 2'd2;

  // PENDING JOBS
  // hfh_syn sends at most one job per slot, so a record per slot replaces a queue.
  reg     [HFH_SLOTS-1:0] pend_valid_q;
  reg     [HFH_SLOTS-1:0] pend_slow_q;
  reg     [          6:0] pend_n_q     [0:HFH_SLOTS-1];
  reg     [          6:0] pend_k_q     [0:HFH_SLOTS-1];
  reg     [          7:0] pend_b_q     [0:HFH_SLOTS-1];
  reg     [      POS-1:0] pend_erase_q [0:HFH_SLOTS-1];

  reg     [          1:0] loc_state_q;
  reg     [HFH_SLOTS-1:0] arriving;
  reg     [HFH_SLOTS-1:0] cand_valid;
  reg     [HFH_SLOTS-1:0] cand_slow;
  reg     [          6:0] cand_n       [0:HFH_SLOTS-1];
  reg     [          6:0] cand_k       [0:HFH_SLOTS-1];
  reg     [          7:0] cand_b       [0:HFH_SLOTS-1];
  reg     [      POS-1:0] cand_erase   [0:HFH_SLOTS-1];
  wire    [HFH_SLOTS-1:0] fast_ready;
  wire    [HFH_SLOTS-1:0] slow_ready;
  reg                     select_valid;
  reg     [          1:0] select_slot;
  integer                 s0;
  integer                 s1;
  integer                 s2;

  // A job arriving while the builder is idle starts at once, without a cycle in the record.
  always @* begin
    for (s2 = 0; s2 < HFH_SLOTS; s2 = s2 + 1) begin
      arriving[s2]   = syn_job_valid && (syn_job_slot == s2[1:0]);
      cand_valid[s2] = pend_valid_q[s2] || arriving[s2];
      if (arriving[s2]) begin
        cand_slow[s2]  = syn_job_data[HFH_JOB_SLOW];
        cand_n[s2]     = syn_job_data[HFH_JOB_N+:7];
        cand_k[s2]     = syn_job_data[HFH_JOB_K+:7];
        cand_b[s2]     = syn_job_data[HFH_JOB_B+:8];
        cand_erase[s2] = syn_job_data[HFH_JOB_ERASE+:POS];
      end else begin
        cand_slow[s2]  = pend_slow_q[s2];
        cand_n[s2]     = pend_n_q[s2];
        cand_k[s2]     = pend_k_q[s2];
        cand_b[s2]     = pend_b_q[s2];
        cand_erase[s2] = pend_erase_q[s2];
      end
    end
  end

  assign fast_ready = cand_valid & ~cand_slow;
  assign slow_ready = cand_valid & cand_slow & {HFH_SLOTS{!era_kes_valid}};

  // Fast jobs first, lowest slot first
  always @* begin
    select_valid = 1'b0;
    select_slot  = 2'd0;
    for (s0 = HFH_SLOTS - 1; s0 >= 0; s0 = s0 - 1) begin
      if (slow_ready[s0]) begin
        select_valid = 1'b1;
        select_slot  = s0[1:0];
      end
    end
    for (s0 = HFH_SLOTS - 1; s0 >= 0; s0 = s0 - 1) begin
      if (fast_ready[s0]) begin
        select_valid = 1'b1;
        select_slot  = s0[1:0];
      end
    end
    if (loc_state_q != LOC_IDLE) begin
      select_valid = 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_valid_q <= {HFH_SLOTS{1'b0}};
      pend_slow_q  <= {HFH_SLOTS{1'b0}};
      for (s1 = 0; s1 < HFH_SLOTS; s1 = s1 + 1) begin
        pend_n_q[s1]     <= 7'd0;
        pend_k_q[s1]     <= 7'd0;
        pend_b_q[s1]     <= 8'd0;
        pend_erase_q[s1] <= {POS{1'b0}};
      end
    end else if (clear) begin
      pend_valid_q <= {HFH_SLOTS{1'b0}};
    end else begin
      if (select_valid) begin
        pend_valid_q[select_slot] <= 1'b0;
      end
      if (syn_job_valid && !(select_valid && select_slot == syn_job_slot)) begin
        pend_valid_q[syn_job_slot] <= 1'b1;
        pend_slow_q[syn_job_slot]  <= syn_job_data[HFH_JOB_SLOW];
        pend_n_q[syn_job_slot]     <= syn_job_data[HFH_JOB_N+:7];
        pend_k_q[syn_job_slot]     <= syn_job_data[HFH_JOB_K+:7];
        pend_b_q[syn_job_slot]     <= syn_job_data[HFH_JOB_B+:8];
        pend_erase_q[syn_job_slot] <= syn_job_data[HFH_JOB_ERASE+:POS];
      end
    end
  end

  // L0 JOB OF THE BUILDER
  reg  [             1:0] loc_slot_q;
  reg                     loc_slow_q;
  reg  [             6:0] loc_n_q;
  reg  [             6:0] loc_k_q;
  reg  [             7:0] loc_b_q;
  reg  [         POS-1:0] loc_erase_q;
  reg  [         POS-1:0] loc_mask_q;
  reg  [             4:0] loc_e_q;
  reg                     loc_issue_q;

  wire [             5:0] low_pos;
  wire [             5:0] high_pos_reversed;
  wire [             5:0] high_pos;
  wire                    mask_found;
  wire [         POS-1:0] mask_reversed;
  wire [         POS-1:0] mask_cleared;
  wire                    pair_one;
  reg                     l1_valid_q;
  reg                     l1_last_q;
  reg  [       SYM_W-1:0] l1_sum_q;
  reg  [       SYM_W-1:0] l1_product_q;
  reg  [DEGREE*SYM_W-1:0] locator_q;
  reg  [DEGREE*SYM_W-1:0] locator_next;
  wire [DEGREE*SYM_W-1:0] handoff_locator;
  wire                    weights_ready;
  wire                    loc_finish;
  wire                    loc_handoff;

  genvar gr;
  generate
    for (gr = 0; gr < POS; gr = gr + 1) begin : g_reverse
      assign mask_reversed[gr] = loc_mask_q[POS-1-gr];
    end
  endgenerate

  // L1 TWO ERASED POSITIONS, THEIR LOCATORS, SUM AND PRODUCT
  // The lowest and the highest position left are taken together. Exponents are below 64,
  // so the product's exponent needs no reduction.
  wire [5:0] exp_low;
  wire [5:0] exp_high;
  wire [7:0] exp_sum;
  wire [SYM_W-1:0] x_low;
  wire [SYM_W-1:0] x_high;
  wire [SYM_W-1:0] x_product;

  hfh_era_find_first #(
      .WIDTH  (POS),
      .INDEX_W(6)
  ) u_low (
      .bits (loc_mask_q),
      .index(low_pos)
  );

  hfh_era_find_first #(
      .WIDTH  (POS),
      .INDEX_W(6)
  ) u_high (
      .bits (mask_reversed),
      .index(high_pos_reversed)
  );

  assign mask_found = (loc_mask_q != {POS{1'b0}});
  assign high_pos = 6'd63 - high_pos_reversed;
  assign pair_one = (low_pos == high_pos);
  assign mask_cleared = loc_mask_q & ~({{(POS - 1) {1'b0}}, 1'b1} << low_pos)
                                   & ~({{(POS - 1) {1'b0}}, 1'b1} << high_pos);
  assign exp_low = loc_n_q[5:0] - 6'd1 - low_pos;
  assign exp_high = loc_n_q[5:0] - 6'd1 - high_pos;
  assign exp_sum = {2'b00, exp_low} + {2'b00, exp_high};

  hfh_gf_pow u_pow_low (
      .e({2'b00, exp_low}),
      .p(x_low)
  );

  hfh_gf_pow u_pow_high (
      .e({2'b00, exp_high}),
      .p(x_high)
  );

  hfh_gf_pow u_pow_product (
      .e(exp_sum),
      .p(x_product)
  );

  // BUILDER CONTROL
  assign loc_finish  = (loc_state_q == LOC_BUILD) && l1_valid_q && l1_last_q;
  assign loc_handoff = (loc_finish || (loc_state_q == LOC_DONE)) && (loc_slow_q || weights_ready);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loc_state_q  <= LOC_IDLE;
      loc_slot_q   <= 2'd0;
      loc_slow_q   <= 1'b0;
      loc_n_q      <= 7'd0;
      loc_k_q      <= 7'd0;
      loc_b_q      <= 8'd0;
      loc_erase_q  <= {POS{1'b0}};
      loc_mask_q   <= {POS{1'b0}};
      loc_e_q      <= 5'd0;
      loc_issue_q  <= 1'b0;
      l1_valid_q   <= 1'b0;
      l1_last_q    <= 1'b0;
      l1_sum_q     <= {SYM_W{1'b0}};
      l1_product_q <= {SYM_W{1'b0}};
    end else if (clear) begin
      loc_state_q <= LOC_IDLE;
      loc_issue_q <= 1'b0;
      l1_valid_q  <= 1'b0;
      l1_last_q   <= 1'b0;
    end else begin
      l1_valid_q <= 1'b0;
      l1_last_q  <= 1'b0;

      case (loc_state_q)
        LOC_IDLE: begin
          if (select_valid) begin
            loc_state_q <= LOC_BUILD;
            loc_slot_q  <= select_slot;
            loc_slow_q  <= cand_slow[select_slot];
            loc_n_q     <= cand_n[select_slot];
            loc_k_q     <= cand_k[select_slot];
            loc_b_q     <= cand_b[select_slot];
            loc_erase_q <= cand_erase[select_slot];
            loc_mask_q  <= cand_erase[select_slot];
            loc_e_q     <= 5'd0;
            loc_issue_q <= 1'b1;
          end
        end
        LOC_BUILD: begin
          if (loc_issue_q) begin
            l1_valid_q  <= 1'b1;
            l1_last_q   <= (mask_cleared == {POS{1'b0}});
            loc_mask_q  <= mask_cleared;
            loc_issue_q <= (mask_cleared != {POS{1'b0}});
            loc_e_q     <= loc_e_q + (!mask_found ? 5'd0 : (pair_one ? 5'd1 : 5'd2));
            if (!mask_found) begin
              l1_sum_q     <= {SYM_W{1'b0}};
              l1_product_q <= {SYM_W{1'b0}};
            end else if (pair_one) begin
              l1_sum_q     <= x_low;
              l1_product_q <= {SYM_W{1'b0}};
            end else begin
              l1_sum_q     <= x_low ^ x_high;
              l1_product_q <= x_product;
            end
          end
          if (loc_finish) begin
            loc_state_q <= loc_handoff ? LOC_IDLE : LOC_DONE;
          end
        end
        LOC_DONE: begin
          if (loc_handoff) begin
            loc_state_q <= LOC_IDLE;
          end
        end
        default: loc_state_q <= LOC_IDLE;
      endcase
    end
  end

  // L2 LOCATOR UPDATE
  // Lambda times (1 + X_lo x)(1 + X_hi x) = 1 + (X_lo + X_hi) x + X_lo X_hi x^2.
  wire    [SYM_W-1:0] lower_one   [1:DEGREE];
  wire    [SYM_W-1:0] lower_two   [1:DEGREE];
  wire    [SYM_W-1:0] sum_product [1:DEGREE];
  wire    [SYM_W-1:0] pair_product[2:DEGREE];
  integer             d3;

  genvar gd;
  generate
    for (gd = 1; gd <= DEGREE; gd = gd + 1) begin : g_update
      if (gd == 1) begin : g_first
        assign lower_one[gd] = 8'd1;
      end else begin : g_other
        assign lower_one[gd] = locator_q[SYM_W*(gd-2)+:SYM_W];
      end

      hfh_gf_mul u_mul_sum (
          .a(l1_sum_q),
          .b(lower_one[gd]),
          .p(sum_product[gd])
      );

      if (gd >= 2) begin : g_pair
        if (gd == 2) begin : g_second
          assign lower_two[gd] = 8'd1;
        end else begin : g_higher
          assign lower_two[gd] = locator_q[SYM_W*(gd-3)+:SYM_W];
        end

        hfh_gf_mul u_mul_pair (
            .a(l1_product_q),
            .b(lower_two[gd]),
            .p(pair_product[gd])
        );
      end
    end
  endgenerate

  always @* begin
    locator_next[0+:SYM_W] = locator_q[0+:SYM_W] ^ sum_product[1];
    for (d3 = 2; d3 <= DEGREE; d3 = d3 + 1) begin
      locator_next[SYM_W*(d3-1)+:SYM_W] = locator_q[SYM_W*(d3-1)+:SYM_W] ^ sum_product[d3]
                                          ^ pair_product[d3];
    end
  end

  always @(posedge clk) begin
    if (loc_state_q == LOC_IDLE) begin
      locator_q <= {(DEGREE * SYM_W) {1'b0}};
    end else if (l1_valid_q) begin
      locator_q <= locator_next;
    end
  end

  // HAND-OFF
  // The locator leaves in the cycle of its last update when the receiver is free.
  assign handoff_locator = (loc_state_q == LOC_DONE) ? locator_q : locator_next;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      era_kes_valid   <= 1'b0;
      era_kes_slot    <= 2'd0;
      era_kes_n       <= 7'd0;
      era_kes_k       <= 7'd0;
      era_kes_b       <= 8'd0;
      era_kes_e       <= 5'd0;
      era_kes_erase   <= {POS{1'b0}};
      era_kes_locator <= {(DEGREE * SYM_W) {1'b0}};
    end else if (clear) begin
      era_kes_valid <= 1'b0;
    end else begin
      if (era_kes_valid && kes_era_ready) begin
        era_kes_valid <= 1'b0;
      end
      if (loc_handoff && loc_slow_q) begin
        era_kes_valid   <= 1'b1;
        era_kes_slot    <= loc_slot_q;
        era_kes_n       <= loc_n_q;
        era_kes_k       <= loc_k_q;
        era_kes_b       <= loc_b_q;
        era_kes_e       <= loc_e_q;
        era_kes_erase   <= loc_erase_q;
        era_kes_locator <= handoff_locator;
      end
    end
  end

  // WEIGHTS
  hfh_era_weights u_weights (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (clear),
      .job_valid  (loc_handoff && !loc_slow_q),
      .job_ready  (weights_ready),
      .job_slot   (loc_slot_q),
      .job_n      (loc_n_q),
      .job_k      (loc_k_q),
      .job_b      (loc_b_q),
      .job_e      (loc_e_q),
      .job_erase  (loc_erase_q),
      .job_locator(handoff_locator),
      .wgt_valid  (era_fix_wgt_valid),
      .wgt_slot   (era_fix_wgt_slot),
      .wgt_pos    (era_fix_wgt_pos),
      .wgt_data   (era_fix_wgt_data),
      .done_valid (era_fix_done_valid),
      .done_slot  (era_fix_done_slot)
  );

  // IDLE
  // Up to three fast jobs can be inside the weight pipeline, one issuing and two draining.
  reg [1:0] weights_jobs_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      weights_jobs_q <= 2'd0;
      era_idle       <= 1'b0;
    end else if (clear) begin
      weights_jobs_q <= 2'd0;
      era_idle       <= 1'b0;
    end else begin
      case ({
        loc_handoff && !loc_slow_q, era_fix_done_valid
      })
        2'b10:   weights_jobs_q <= weights_jobs_q + 2'd1;
        2'b01:   weights_jobs_q <= weights_jobs_q - 2'd1;
        default: weights_jobs_q <= weights_jobs_q;
      endcase
      era_idle <= (pend_valid_q == {HFH_SLOTS{1'b0}}) && (loc_state_q == LOC_IDLE)
                  && (weights_jobs_q == 2'd0) && !era_kes_valid && !syn_job_valid;
    end
  end

endmodule
