// One key-equation lane: erasure product, solver and Chien search for two columns of a word.

module hfh_kes_lane (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         clear,
    input  wire         go,
    input  wire [255:0] syndromes,
    input  wire [  4:0] block_nk,
    input  wire [  4:0] block_e,
    input  wire [  4:0] block_spare,
    input  wire [  6:0] block_n,
    input  wire [ 63:0] block_erase,
    input  wire [127:0] block_locator,
    input  wire [511:0] factors,
    output wire         done,
    output wire [255:0] results,
    output wire [  1:0] fails
);

  wire         product_done;
  wire [255:0] products;
  wire         solver_done;
  wire [143:0] locators;
  wire [255:0] evaluators;
  wire [  9:0] lengths;
  wire         chien_done;

  hfh_kes_erasure_mul u_product (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (clear),
      .go           (go),
      .syndromes    (syndromes),
      .block_nk     (block_nk),
      .block_e      (block_e),
      .block_locator(block_locator),
      .done         (product_done),
      .products     (products)
  );

  hfh_kes_solver u_solver (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (clear),
      .go         (go),
      .products   (products),
      .block_e    (block_e),
      .block_spare(block_spare),
      .block_nk   (block_nk),
      .done       (solver_done),
      .locators   (locators),
      .evaluators (evaluators),
      .lengths    (lengths)
  );

  hfh_kes_chien u_chien (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (clear),
      .go         (go),
      .locators   (locators),
      .evaluators (evaluators),
      .lengths    (lengths),
      .block_n    (block_n),
      .block_e    (block_e),
      .block_spare(block_spare),
      .block_erase(block_erase),
      .factors    (factors),
      .done       (chien_done),
      .results    (results),
      .fails      (fails)
  );

  assign done = product_done && solver_done && chien_done;

endmodule
