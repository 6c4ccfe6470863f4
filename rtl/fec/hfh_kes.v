// Slow-path column decoder: four key-equation lanes stepping through the words of one slot.

module hfh_kes (
    input  wire          clk,
    input  wire          rst_n,
    input  wire          clear,
    input  wire          era_kes_valid,
    output reg           kes_era_ready,
    input  wire [   1:0] era_kes_slot,
    input  wire [   6:0] era_kes_n,
    input  wire [   6:0] era_kes_k,
    input  wire [   7:0] era_kes_b,
    input  wire [   4:0] era_kes_e,
    input  wire [  63:0] era_kes_erase,
    input  wire [ 127:0] era_kes_locator,
    output reg           kes_syn_rd_valid,
    output reg  [   1:0] kes_syn_rd_slot,
    output reg  [   7:0] kes_syn_rd_word,
    input  wire [1023:0] syn_kes_rd_data,
    output reg           kes_syn_wr_valid,
    output reg  [   1:0] kes_syn_wr_slot,
    output reg  [   7:0] kes_syn_wr_word,
    output reg  [1023:0] kes_syn_wr_data,
    output reg           kes_fix_fail_valid,
    output reg  [   1:0] kes_fix_fail_slot,
    output reg  [  10:0] kes_fix_fail_column,
    output reg           kes_fix_done_valid,
    output reg  [   1:0] kes_fix_done_slot,
    input  wire          fix_kes_abandon_valid,
    input  wire [   1:0] fix_kes_abandon_slot,
    output reg           kes_idle
);

  `include "hfh_defs.vh"
  `include "hfh_fec_defs.vh"

  localparam integer LANES = 4;
  localparam integer COLS = HFH_FEC_COLS_PER_WORD;
  localparam integer COLUMN_W = 128;
  localparam integer LANE_W = 2 * COLUMN_W;
  localparam integer WORDS = HFH_SYN_WORDS;
  localparam integer STEPS = WORDS + 4;  // read, product, solver, Chien, write
  localparam integer RD_LAT = HFH_FEC_SYN_RD_LAT;
  localparam integer COLUMN_COUNT = 1478;
  localparam integer LAST_COLUMNS = COLUMN_COUNT - COLS * (WORDS - 1);  // columns of the last word
  localparam [6:0] PARITY_MAX = HFH_SYN_PER_COL;
  localparam [7:0] WORD_COUNT = WORDS[7:0];
  localparam [7:0] LAST_WORD = WORD_COUNT - 8'd1;

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_SETUP = 2'd1;
  localparam [1:0] ST_RUN = 2'd2;
  localparam [1:0] ST_FINISH = 2'd3;

  integer                 i0;
  integer                 i1;
  integer                 i2;

  // JOB
  reg     [          1:0] state_q;
  reg     [          1:0] slot_q;
  reg     [          6:0] block_n_q;
  reg     [          7:0] block_b_q;
  reg     [          4:0] block_e_q;
  reg     [          4:0] block_nk_q;
  reg     [          4:0] block_spare_q;  // n - k - e
  reg     [         63:0] block_erase_q;
  reg     [        127:0] block_locator_q;
  reg     [HFH_SLOTS-1:0] abandon_pending_q;
  reg                     factors_start_q;
  reg                     done_late_q;  // the done pulse was in the previous cycle

  wire                    job_take;
  wire    [          6:0] job_difference;
  wire    [          4:0] job_nk;
  wire    [          4:0] job_spare;  // n - k - e
  wire    [          5:0] block_last;
  wire                    job_abandoned;
  wire                    abandon_current;
  wire                    abandon_late;
  wire                    factors_done;
  wire    [        511:0] factors;

  assign job_take = era_kes_valid && kes_era_ready;
  assign job_difference = era_kes_n - era_kes_k;
  assign job_nk = (job_difference > PARITY_MAX) ? PARITY_MAX[4:0] : job_difference[4:0];

  // One solver iteration per syndrome left after the erasures, not 2t, and a column fails
  // when 2L > n - k - e, so an odd n - k - e and t = 0 still check every syndrome.
  assign job_spare = (job_nk > era_kes_e) ? (job_nk - era_kes_e) : 5'd0;
  assign block_last = block_n_q[5:0] - 6'd1;
  assign job_abandoned   = abandon_pending_q[era_kes_slot]
                           || (fix_kes_abandon_valid && fix_kes_abandon_slot == era_kes_slot);
  assign abandon_current = fix_kes_abandon_valid && fix_kes_abandon_slot == slot_q
                           && (state_q == ST_SETUP || state_q == ST_RUN);

  // An abandon may cross the done pulse of its slot by a cycle, and then it is dropped.
  // The slot is compared with the done slot, because the next job may already be taken.
  assign abandon_late    = fix_kes_abandon_valid
                           && ((fix_kes_abandon_slot == slot_q && state_q == ST_FINISH)
                               || (fix_kes_abandon_slot == kes_fix_done_slot
                                   && (kes_fix_done_valid || done_late_q)));

  // STEPS
  reg  [             7:0] step_q;  // steps started
  reg                     first_step_q;
  reg                     read_wait_q;
  reg  [      RD_LAT-1:0] read_shift_q;
  reg  [          1023:0] read_buffer_q;
  reg                     product_valid_q;
  reg                     solver_valid_q;
  reg                     chien_valid_q;
  reg  [             7:0] product_word_q;
  reg  [             7:0] solver_word_q;
  reg  [             7:0] chien_word_q;
  reg  [        COLS-1:0] fail_bits_q;
  reg  [             7:0] fail_word_q;

  wire [       LANES-1:0] lane_done;
  wire [LANES*LANE_W-1:0] lane_results;
  wire [        COLS-1:0] lane_fails;
  wire                    writer_idle;
  wire                    step_ready;
  wire                    go;
  wire                    run_end;

  assign writer_idle = !kes_syn_wr_valid && (fail_bits_q == {COLS{1'b0}});
  assign step_ready = first_step_q || ((lane_done == {LANES{1'b1}}) && !read_wait_q && writer_idle);
  assign go = (state_q == ST_RUN) && step_ready && (step_q != STEPS[7:0]) && !abandon_current;
  assign run_end = (state_q == ST_RUN) && step_ready && (step_q == STEPS[7:0]);

  // CONTROL
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q            <= ST_IDLE;
      kes_era_ready      <= 1'b0;
      slot_q             <= 2'd0;
      abandon_pending_q  <= {HFH_SLOTS{1'b0}};
      factors_start_q    <= 1'b0;
      step_q             <= 8'd0;
      first_step_q       <= 1'b0;
      kes_fix_done_valid <= 1'b0;
      kes_fix_done_slot  <= 2'd0;
      kes_idle           <= 1'b0;
      done_late_q        <= 1'b0;
    end else if (clear) begin
      state_q            <= ST_IDLE;
      kes_era_ready      <= 1'b0;
      abandon_pending_q  <= {HFH_SLOTS{1'b0}};
      factors_start_q    <= 1'b0;
      first_step_q       <= 1'b0;
      kes_fix_done_valid <= 1'b0;
      kes_idle           <= 1'b0;
      done_late_q        <= 1'b0;
    end else begin
      done_late_q        <= kes_fix_done_valid;
      factors_start_q    <= 1'b0;
      kes_fix_done_valid <= 1'b0;
      kes_idle           <= (state_q == ST_IDLE);

      // Abandons of slots not being decoded wait for their job
      if (fix_kes_abandon_valid && !abandon_current && !abandon_late) begin
        abandon_pending_q[fix_kes_abandon_slot] <= 1'b1;
      end

      case (state_q)
        ST_IDLE: begin
          kes_era_ready <= !job_take;
          if (job_take) begin
            slot_q                          <= era_kes_slot;
            abandon_pending_q[era_kes_slot] <= 1'b0;
            if (job_abandoned) begin
              state_q <= ST_FINISH;
            end else begin
              state_q         <= ST_SETUP;
              factors_start_q <= 1'b1;
            end
          end
        end
        ST_SETUP: begin
          if (abandon_current) begin
            state_q <= ST_FINISH;
          end else if (factors_done && !factors_start_q) begin
            state_q      <= ST_RUN;
            step_q       <= 8'd0;
            first_step_q <= 1'b1;
          end
        end
        ST_RUN: begin
          if (abandon_current || run_end) begin
            state_q <= ST_FINISH;
          end
          if (go) begin
            step_q       <= step_q + 8'd1;
            first_step_q <= 1'b0;
          end
        end
        default: begin
          kes_fix_done_valid <= 1'b1;
          kes_fix_done_slot  <= slot_q;
          kes_era_ready      <= 1'b1;
          state_q            <= ST_IDLE;
        end
      endcase
    end
  end

  // Block parameters hold for the whole job
  always @(posedge clk) begin
    if (job_take) begin
      block_n_q       <= era_kes_n;
      block_b_q       <= era_kes_b;
      block_e_q       <= era_kes_e;
      block_nk_q      <= job_nk;
      block_spare_q   <= job_spare;
      block_erase_q   <= era_kes_erase;
      block_locator_q <= era_kes_locator;
    end
  end

  // FORNEY FACTORS
  hfh_kes_factors u_factors (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (clear),
      .start        (factors_start_q),
      .block_last   (block_last),
      .block_b      (block_b_q),
      .block_erase  (block_erase_q),
      .block_locator(block_locator_q),
      .done         (factors_done),
      .factors      (factors)
  );

  // READ
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kes_syn_rd_valid <= 1'b0;
      kes_syn_rd_slot  <= 2'd0;
      kes_syn_rd_word  <= 8'd0;
      read_wait_q      <= 1'b0;
      read_shift_q     <= {RD_LAT{1'b0}};
    end else if (clear || abandon_current) begin
      kes_syn_rd_valid <= 1'b0;
      read_wait_q      <= 1'b0;
      read_shift_q     <= {RD_LAT{1'b0}};
    end else begin
      kes_syn_rd_valid <= go && (step_q < WORD_COUNT);
      if (go) begin
        kes_syn_rd_slot <= slot_q;
        kes_syn_rd_word <= step_q;
      end
      read_shift_q[0] <= kes_syn_rd_valid;
      for (i0 = 1; i0 < RD_LAT; i0 = i0 + 1) begin
        read_shift_q[i0] <= read_shift_q[i0-1];
      end
      if (go && (step_q < WORD_COUNT)) begin
        read_wait_q <= 1'b1;
      end else if (read_shift_q[RD_LAT-1]) begin
        read_wait_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (read_shift_q[RD_LAT-1]) begin
      read_buffer_q <= syn_kes_rd_data;
    end
  end

  // WORD PIPELINE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      product_valid_q <= 1'b0;
      solver_valid_q  <= 1'b0;
      chien_valid_q   <= 1'b0;
      product_word_q  <= 8'd0;
      solver_word_q   <= 8'd0;
      chien_word_q    <= 8'd0;
    end else if (clear || abandon_current || (state_q == ST_IDLE)) begin
      product_valid_q <= 1'b0;
      solver_valid_q  <= 1'b0;
      chien_valid_q   <= 1'b0;
    end else if (go) begin
      product_valid_q <= (step_q >= 8'd1) && (step_q <= WORD_COUNT);
      product_word_q  <= step_q - 8'd1;
      solver_valid_q  <= product_valid_q;
      solver_word_q   <= product_word_q;
      chien_valid_q   <= solver_valid_q;
      chien_word_q    <= solver_word_q;
    end
  end

  // LANES
  genvar gl;
  generate
    for (gl = 0; gl < LANES; gl = gl + 1) begin : g_lane
      hfh_kes_lane u_lane (
          .clk          (clk),
          .rst_n        (rst_n),
          .clear        (clear),
          .go           (go),
          .syndromes    (read_buffer_q[LANE_W*gl+:LANE_W]),
          .block_nk     (block_nk_q),
          .block_e      (block_e_q),
          .block_spare  (block_spare_q),
          .block_n      (block_n_q),
          .block_erase  (block_erase_q),
          .block_locator(block_locator_q),
          .factors      (factors),
          .done         (lane_done[gl]),
          .results      (lane_results[LANE_W*gl+:LANE_W]),
          .fails        (lane_fails[2*gl+:2])
      );
    end
  endgenerate

  // WRITE
  // A failed column is written as zeros, and the columns past 1,477 are never reported.
  reg [COLS-1:0] fail_report;
  reg [  1023:0] write_data;

  always @* begin
    for (i1 = 0; i1 < COLS; i1 = i1 + 1) begin
      fail_report[i1] = lane_fails[i1] && !(chien_word_q == LAST_WORD && i1 >= LAST_COLUMNS);
      write_data[COLUMN_W*i1+:COLUMN_W] = lane_fails[i1] ? {COLUMN_W{1'b0}}
                                                       : lane_results[COLUMN_W*i1+:COLUMN_W];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kes_syn_wr_valid <= 1'b0;
      kes_syn_wr_slot  <= 2'd0;
      kes_syn_wr_word  <= 8'd0;
      fail_bits_q      <= {COLS{1'b0}};
      fail_word_q      <= 8'd0;
    end else if (clear || abandon_current) begin
      kes_syn_wr_valid <= 1'b0;
      fail_bits_q      <= {COLS{1'b0}};
    end else if (go && chien_valid_q) begin
      kes_syn_wr_valid <= 1'b1;
      kes_syn_wr_slot  <= slot_q;
      kes_syn_wr_word  <= chien_word_q;
      fail_bits_q      <= fail_report;
      fail_word_q      <= chien_word_q;
    end else begin
      kes_syn_wr_valid <= 1'b0;
      if (!kes_syn_wr_valid) begin
        fail_bits_q <= fail_bits_q & (fail_bits_q - 1'b1);
      end
    end
  end

  always @(posedge clk) begin
    if (go && chien_valid_q) begin
      kes_syn_wr_data <= write_data;
    end
  end

  // FAIL REPORTS
  reg [2:0] fail_index;

  always @* begin
    fail_index = 3'd0;
    for (i2 = COLS - 1; i2 >= 0; i2 = i2 - 1) begin
      if (fail_bits_q[i2]) begin
        fail_index = i2[2:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kes_fix_fail_valid  <= 1'b0;
      kes_fix_fail_slot   <= 2'd0;
      kes_fix_fail_column <= 11'd0;
    end else if (clear || abandon_current) begin
      kes_fix_fail_valid <= 1'b0;
    end else begin
      kes_fix_fail_valid  <= !kes_syn_wr_valid && (fail_bits_q != {COLS{1'b0}});
      kes_fix_fail_slot   <= slot_q;
      kes_fix_fail_column <= {fail_word_q, fail_index};
    end
  end

endmodule
