// H = Lambda2 S mod x^(n-k) for the two columns of a lane, by Horner's rule.

module hfh_kes_erasure_mul (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         clear,
    input  wire         go,
    input  wire [255:0] syndromes,      // column c, syndrome i at [128c + 8i +: 8]
    input  wire [  4:0] block_nk,       // n - k
    input  wire [  4:0] block_e,
    input  wire [127:0] block_locator,
    output reg          done,
    output wire [255:0] products        // H, laid out like the syndromes
);

  localparam integer SYM_W = 8;
  localparam integer SYNDROMES = 16;
  localparam integer COLUMN_W = SYM_W * SYNDROMES;

  reg     [      COLUMN_W-1:0] source_q                                   [0:1];
  reg     [COLUMN_W-SYM_W-1:0] accumulator_q;  // x^15 is never shifted up
  reg     [      COLUMN_W-1:0] result_q                                   [0:1];
  reg     [               4:0] degree_q;
  reg                          column_q;
  reg                          active_q;
  reg     [         SYM_W-1:0] coefficient;
  wire    [               3:0] degree_below;
  wire    [      COLUMN_W-1:0] scaled;
  wire    [      COLUMN_W-1:0] accumulator_next;
  reg     [      COLUMN_W-1:0] nk_mask;
  wire    [      COLUMN_W-1:0] source_active;
  integer                      i;

  // SYNDROME MASKS
  always @* begin
    for (i = 0; i < SYNDROMES; i = i + 1) begin
      nk_mask[SYM_W*i+:SYM_W] = (i < block_nk) ? {SYM_W{1'b1}} : {SYM_W{1'b0}};
    end
  end

  // HORNER STEP
  assign degree_below = degree_q[3:0] - 4'd1;

  always @* begin
    if (degree_q == 5'd0) begin
      coefficient = 8'd1;
    end else begin
      coefficient = block_locator[SYM_W*degree_below+:SYM_W];
    end
  end

  assign source_active = column_q ? source_q[1] : source_q[0];

  genvar gi;
  generate
    for (gi = 0; gi < SYNDROMES; gi = gi + 1) begin : g_mul
      hfh_gf_mul u_mul (
          .a(coefficient),
          .b(source_active[SYM_W*gi+:SYM_W]),
          .p(scaled[SYM_W*gi+:SYM_W])
      );
    end
  endgenerate

  assign accumulator_next = {accumulator_q, {SYM_W{1'b0}}} ^ scaled;

  // CONTROL
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      column_q <= 1'b0;
      degree_q <= 5'd0;
      done     <= 1'b0;
    end else if (clear) begin
      active_q <= 1'b0;
      column_q <= 1'b0;
      degree_q <= 5'd0;
      done     <= 1'b0;
    end else if (go) begin
      active_q <= 1'b1;
      column_q <= 1'b0;
      degree_q <= block_e;
      done     <= 1'b0;
    end else if (active_q) begin
      if (degree_q != 5'd0) begin
        degree_q <= degree_q - 5'd1;
      end else if (!column_q) begin
        column_q <= 1'b1;
        degree_q <= block_e;
      end else begin
        active_q <= 1'b0;
        done     <= 1'b1;
      end
    end
  end

  // DATAPATH
  always @(posedge clk) begin
    if (go) begin
      source_q[0]   <= syndromes[0+:COLUMN_W] & nk_mask;
      source_q[1]   <= syndromes[COLUMN_W+:COLUMN_W] & nk_mask;
      accumulator_q <= {(COLUMN_W - SYM_W) {1'b0}};
    end else if (active_q) begin
      if (degree_q == 5'd0) begin
        accumulator_q <= {(COLUMN_W - SYM_W) {1'b0}};
        if (column_q) begin
          result_q[1] <= accumulator_next & nk_mask;
        end else begin
          result_q[0] <= accumulator_next & nk_mask;
        end
      end else begin
        accumulator_q <= accumulator_next[COLUMN_W-SYM_W-1:0];
      end
    end
  end

  assign products = {result_q[1], result_q[0]};

endmodule
