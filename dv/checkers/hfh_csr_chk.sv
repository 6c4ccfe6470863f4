// APB protocol and register invariants for hfh_csr.

module hfh_csr_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [15:0] paddr,
    input logic [31:0] pwdata,
    input logic [31:0] prdata,
    input logic        pready,
    input logic        pslverr,
    input logic        irq,
    input logic        csr_enable,
    input logic        csr_clear,
    input logic        csr_quiesce,
    input logic [63:0] csr_time,
    input logic        csr_chan_rst_valid,
    input logic        arb_chan_rst_busy,
    input logic        msg_idle,
    input logic        req_idle,
    input logic        wr_time_hi,
    input logic [31:0] time_inc_q,
    input logic [ 8:0] irq_status_q,
    input logic [ 8:0] irq_enable_q,
    input logic [31:0] csr_stale_timeout,
    input logic        stale_timeout_write,
    input logic [63:0] chan_stale,
    input logic        stale_set,
    input logic [ 3:0] rx_hdr_valid,
    input logic [23:0] rx_hdr_channel
);

  logic apb_setup;
  logic stat_read;

  assign apb_setup = psel && !penable;
  assign stat_read = !pwrite && (paddr[15:10] == 6'b0011_00) && (paddr[3:2] != 2'd3);

  // RESET
  // Flops whose reset was already low at time 0 see no reset edge and only reset at
  // the first clock edge, so the check starts from the second edge in reset.
  logic reset_seen_q = 1'b0;

  always @(posedge clk) reset_seen_q <= !rst_n;

  a_pready_reset :
  assert property (@(posedge clk) (reset_seen_q && !rst_n) |-> !pready)
  else $error("%m: PREADY high in reset");

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {pready, pslverr, irq, csr_enable, csr_clear, csr_quiesce, csr_chan_rst_valid}
  ))
  else $error("%m: control output unknown");

  // APB MASTER
  a_master_enable :
  assert property (@(posedge clk) disable iff (!rst_n) penable |-> psel)
  else $error("%m: PENABLE without PSEL");

  a_master_access :
  assert property (@(posedge clk) disable iff (!rst_n) apb_setup |=> psel && penable)
  else $error("%m: setup phase not followed by an access phase");

  a_master_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (psel && penable && !pready) |=> psel && penable && $stable(
      {paddr, pwrite, pwdata}
  ))
  else $error("%m: transfer changed while waiting");

  // APB SLAVE
  a_pready_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> psel && penable)
  else $error("%m: PREADY outside an access phase");

  a_pslverr_pready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready)
  else $error("%m: PSLVERR without PREADY");

  a_zero_wait :
  assert property (@(posedge clk) disable iff (!rst_n) (apb_setup && !stat_read) |=> pready)
  else $error("%m: wait state on a register without one");

  a_stat_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      (apb_setup && stat_read) |=> !pready ##1 pready)
  else $error("%m: channel status read without exactly one wait state");

  // An access phase ends within two cycles, also when its setup phase fell in reset.
  int access_wait;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) access_wait <= 0;
    else if (psel && penable && !pready) access_wait <= access_wait + 1;
    else access_wait <= 0;
  end

  a_access_ends :
  assert property (@(posedge clk) disable iff (!rst_n) access_wait <= 2)
  else $error("%m: access phase without PREADY for %0d cycles", access_wait);

  a_prdata_known :
  assert property (@(posedge clk) disable iff (!rst_n) (pready && !pwrite) |-> !$isunknown(prdata))
  else $error("%m: PRDATA unknown on a read");

  // DATAPATH RESET
  a_clear_length :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      csr_clear
  ) |-> csr_clear [* 16] ##1 !csr_clear)
  else $error("%m: datapath clear not exactly 16 cycles");

  a_clear_quiesce :
  assert property (@(posedge clk) disable iff (!rst_n) csr_clear |-> csr_quiesce)
  else $error("%m: clear without quiesce");

  a_clear_idle :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      csr_clear
  ) |-> $past(
      msg_idle && req_idle
  ))
  else $error("%m: clear started before the outputs were idle");

  a_quiesce_end :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(csr_quiesce) |-> $past(csr_clear))
  else $error("%m: quiesce ended without a clear");

  // CHANNEL RESET
  a_chan_rst_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) csr_chan_rst_valid |=> !csr_chan_rst_valid)
  else $error("%m: channel reset start longer than one cycle");

  a_chan_rst_idle :
  assert property (@(posedge clk) disable iff (!rst_n) csr_chan_rst_valid |-> !arb_chan_rst_busy)
  else $error("%m: channel reset started while one is busy");

  // The arbiter must raise its busy flag in the cycle after the start pulse.
  a_chan_rst_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      (csr_chan_rst_valid && !csr_clear) |=> arb_chan_rst_busy || csr_clear)
  else $error("%m: arbiter did not take the channel reset");

  // TIME AND INTERRUPT
  a_time_step :
  assert property (@(posedge clk) disable iff (!rst_n) (!wr_time_hi && $past(
      rst_n
  )) |=> csr_time == $past(
      csr_time
  ) + {32'd0, $past(
      time_inc_q
  )})
  else $error("%m: time counter step wrong");

  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> irq == $past(
      |(irq_status_q & irq_enable_q)
  ))
  else $error("%m: irq does not follow status and enable");

  // STALE CHANNELS
  logic [63:0] seen;

  always_comb begin
    seen = '0;
    for (int line = 0; line < 4; line++)
    if (rx_hdr_valid[line]) seen[rx_hdr_channel[line*6+:6]] = 1'b1;
  end

  a_stale_off :
  assert property (@(posedge clk) disable iff (!rst_n) (csr_stale_timeout == 0) |=> chan_stale == '0)
  else $error("%m: stale bit set with detection off");

  a_stale_write :
  assert property (@(posedge clk) disable iff (!rst_n) stale_timeout_write |=> chan_stale == '0)
  else $error("%m: stale bit kept across a STALE_TIMEOUT write");

  a_stale_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> (chan_stale & $past(seen)) == '0)
  else $error("%m: stale bit left set by a header of its channel");

  a_stale_irq :
  assert property (@(posedge clk) disable iff (!rst_n) stale_set |=> irq_status_q[6])
  else $error("%m: STALE interrupt not set");

  a_stale_irq_cause :
  assert property (@(posedge clk) disable iff (!rst_n) stale_set |-> ((chan_stale & ~$past(
      chan_stale
  )) != '0))
  else $error("%m: STALE interrupt event without a stale bit rising");

  a_stale_rise :
  assert property (@(posedge clk) disable iff (!rst_n) ((chan_stale & ~$past(
      chan_stale
  )) != '0) |-> stale_set)
  else $error("%m: stale bit rose without the interrupt event");

endmodule

bind hfh_csr hfh_csr_chk u_hfh_csr_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .psel              (psel),
    .penable           (penable),
    .pwrite            (pwrite),
    .paddr             (paddr),
    .pwdata            (pwdata),
    .prdata            (prdata),
    .pready            (pready),
    .pslverr           (pslverr),
    .irq               (irq),
    .csr_enable        (csr_enable),
    .csr_clear         (csr_clear),
    .csr_quiesce       (csr_quiesce),
    .csr_time          (csr_time),
    .csr_chan_rst_valid(csr_chan_rst_valid),
    .arb_chan_rst_busy (arb_chan_rst_busy),
    .msg_idle          (msg_idle),
    .req_idle          (req_idle),
    .wr_time_hi        (wr_time_hi),
    .time_inc_q        (time_inc),
    .irq_status_q      (irq_status_q),
    .irq_enable_q      (irq_enable_q),
    .csr_stale_timeout (stale_timeout),
    .stale_timeout_write(wr_stale_timeout),
    .chan_stale        (chan_stale),
    .stale_set         (stale_set),
    .rx_hdr_valid      (rx_hdr_valid),
    .rx_hdr_channel    (rx_hdr_channel)
);
