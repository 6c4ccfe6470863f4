module tb_gf;

  logic [7:0] mul_a;
  logic [7:0] mul_b;
  logic [7:0] mul_p;
  logic [7:0] table_in;
  logic [7:0] inv_out;
  logic [7:0] pow_out;
  logic [7:0] log_out;

  logic [7:0] mul_expected[65536];
  logic [7:0] inv_expected[256];
  logic [7:0] pow_expected[256];
  logic [7:0] log_expected[256];

  int errors = 0;
  int checks = 0;

  hfh_gf_mul u_mul (
      .a(mul_a),
      .b(mul_b),
      .p(mul_p)
  );

  hfh_gf_inv u_inv (
      .a  (table_in),
      .inv(inv_out)
  );

  hfh_gf_pow u_pow (
      .e(table_in),
      .p(pow_out)
  );

  hfh_gf_log u_log (
      .a(table_in),
      .e(log_out)
  );

  task automatic check(string what, int index, logic [7:0] actual, logic [7:0] expected);
    checks++;
    if (actual !== expected) begin
      errors++;
      if (errors < 20)
        $display("ERROR %s[%0d] = %02x, expected %02x", what, index, actual, expected);
    end
  endtask

  initial begin
    string dir;
    if (!$value$plusargs("vectors=%s", dir)) dir = ".";
    $readmemh({dir, "/gf_mul.hex"}, mul_expected);
    $readmemh({dir, "/gf_inv.hex"}, inv_expected);
    $readmemh({dir, "/gf_pow.hex"}, pow_expected);
    $readmemh({dir, "/gf_log.hex"}, log_expected);

    // ALL PRODUCTS
    for (int a = 0; a < 256; a++) begin
      for (int b = 0; b < 256; b++) begin
        mul_a = 8'(a);
        mul_b = 8'(b);
        #1;
        check("mul", a * 256 + b, mul_p, mul_expected[a*256+b]);
      end
    end

    // TABLES
    for (int i = 0; i < 256; i++) begin
      table_in = 8'(i);
      #1;
      check("inv", i, inv_out, inv_expected[i]);
      check("pow", i, pow_out, pow_expected[i]);
      check("log", i, log_out, log_expected[i]);
    end

    if (errors == 0 && checks == 65536 + 3 * 256) $display("TEST PASS %0d checks", checks);
    else $display("TEST FAIL %0d errors in %0d checks", errors, checks);
    $finish;
  end

endmodule
