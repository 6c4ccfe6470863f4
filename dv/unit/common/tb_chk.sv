module tb_chk;

  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  int          violation = 0;

  logic        push = 1'b0;
  logic        pop = 1'b0;
  logic [ 7:0] push_data = '0;
  logic        full;
  logic        empty;
  logic [ 7:0] pop_data;
  logic [ 1:0] count;

  logic        tvalid = 1'b0;
  logic        tready = 1'b0;
  logic [63:0] tdata = '0;
  logic [ 7:0] tkeep = 8'hFF;

  logic        sp_en = 1'b0;
  logic [ 6:0] sp_addr = '0;
  logic [15:0] sp_rdata;
  logic        rf_we = 1'b0;
  logic        rf_re = 1'b0;
  logic [ 5:0] rf_waddr = '0;
  logic [ 5:0] rf_raddr = '0;
  logic [15:0] rf_rdata;

  always #5 clk = ~clk;

  hfh_fifo #(
      .WIDTH(8),
      .DEPTH(2)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .push     (push),
      .push_data(push_data),
      .full     (full),
      .pop      (pop),
      .pop_data (pop_data),
      .empty    (empty),
      .count    (count)
  );

  hfh_axis_chk #(
      .DATA_W    (64),
      .CHECK_KEEP(1'b1)
  ) u_axis_chk (
      .clk   (clk),
      .rst_n (rst_n),
      .clear (1'b0),
      .tvalid(tvalid),
      .tready(tready),
      .tdata (tdata),
      .tkeep (tkeep),
      .tlast (1'b0),
      .tuser (1'b0),
      .tid   (1'b0)
  );

  hfh_ram_sp #(
      .WIDTH(16),
      .DEPTH(100)
  ) u_sp (
      .clk  (clk),
      .en   (sp_en),
      .we   (1'b1),
      .addr (sp_addr),
      .wdata(16'h1234),
      .rdata(sp_rdata)
  );

  hfh_ram_1r1w #(
      .WIDTH(16),
      .DEPTH(50)
  ) u_rf (
      .clk  (clk),
      .we   (rf_we),
      .waddr(rf_waddr),
      .wdata(16'h5678),
      .re   (rf_re),
      .raddr(rf_raddr),
      .rdata(rf_rdata)
  );

  // Legal traffic first, then the one violation chosen by +violation.
  initial begin
    void'($value$plusargs("violation=%d", violation));
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    // Full stays high until the first edge after reset.
    @(negedge clk);
    @(negedge clk);
    push = 1'b1;
    tvalid = 1'b1;
    sp_en = 1'b1;
    sp_addr = 7'd99;
    rf_we = 1'b1;
    rf_re = 1'b1;
    rf_waddr = 6'd49;
    rf_raddr = 6'd3;
    @(negedge clk);
    @(negedge clk);
    push   = 1'b0;
    tready = 1'b1;
    @(negedge clk);
    tready = 1'b0;
    tdata = 64'h1;
    pop = 1'b1;
    @(negedge clk);
    pop = 1'b0;
    @(negedge clk);

    case (violation)
      1: push = 1'b1;
      2: begin
        pop = 1'b1;
        @(negedge clk);
        @(negedge clk);
      end
      3: tvalid = 1'b0;
      4: tdata = 64'h2;
      5: begin
        tready = 1'b1;
        @(negedge clk);
        tkeep = 8'h1E;
      end
      6: sp_addr = 7'd100;
      7: rf_raddr = rf_waddr;
      8: rf_waddr = 6'd50;
      default: ;
    endcase
    repeat (4) @(negedge clk);
    $display("TEST PASS no assertion fired");
    $finish;
  end

  always @(negedge clk) if (violation == 1 && full) push = 1'b1;

endmodule
