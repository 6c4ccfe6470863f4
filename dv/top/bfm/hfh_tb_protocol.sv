`timescale 1ps / 1ps

module hfh_tb_protocol #(
    parameter int LINES = 4
) (
    input logic            clk,
    input logic            rst_n,
    input longint unsigned cycle,
    input logic            go,
    input int unsigned     ready_delay,
    input int unsigned     apb_ready_delay,
    input int unsigned     clear_cycles,
    input logic            line_tvalid [LINES],
    input logic            line_tready [LINES],
    input logic            m_msg_tvalid,
    input logic            m_req_tvalid,
    input logic            psel,
    input logic            penable,
    input logic            pwrite,
    input logic [15:0]     paddr,
    input logic            pready,
    input logic            pslverr,
    input logic            irq,
    input int              event_fd
);

  bit              require_access = 1'b0;
  bit              apb_first_pending = 1'b0;
  bit              apb_status_wait = 1'b0;
  bit              apb_hw_access = 1'b0;   // APB setup phase in its first cycle after rst_n
  bit              rst_seen_low = 1'b0;
  bit              in_hw_reset = 1'b1;     // from rst_n low until tready returns
  longint unsigned rst_rise_cycle = 0;
  bit              ready_low = 1'b1;
  longint unsigned ready_fall_cycle = 0;
  bit              ready_fall_in_hw = 1'b1;
  bit              go_logged = 1'b0;
  logic            irq_seen = 1'b0;

  initial void'($value$plusargs("require_reset_access=%d", require_access));

  always @(posedge clk) begin
    automatic logic any_ready = 1'b0;
    automatic logic all_ready = 1'b1;
    automatic logic [LINES:0] access = '0;

    for (int line = 0; line < LINES; line++) begin
      any_ready = any_ready | line_tready[line];
      all_ready = all_ready & line_tready[line];
      access[line] = line_tvalid[line] && line_tready[line];
    end
    // An APB transfer counts when its setup phase is in this cycle. One that starts in the
    // first cycle after a reset must then complete as at any other time: with no wait
    // state, except a channel status read, which takes one.
    access[LINES] = psel && !penable;
    if (apb_first_pending) begin
      apb_first_pending = 1'b0;
      if (!(psel && penable && pready)) begin
        tb_top.fail("APB transfer started in the first cycle after a reset took a wait state");
      end
    end
    if (apb_status_wait) begin
      apb_status_wait = 1'b0;
      apb_first_pending = 1'b1;
    end

    if (cycle != 0 && irq !== irq_seen) begin
      irq_seen = irq;
      $fdisplay(event_fd, "%0d irq %0d", cycle, irq);
    end

    if (go && !go_logged) begin
      go_logged = 1'b1;
      $fdisplay(event_fd, "%0d go", cycle);
    end

    // HARDWARE RESET
    // Cycle 0 is not checked. With a random initial state a synchronized reset net can
    // start low, see no falling edge and leave its flops unreset until the first edge,
    // whereas the clear pins of the real flops are level-sensitive.
    if (cycle == 0) begin
      rst_seen_low = !rst_n;
      rst_rise_cycle = cycle + 1;
      if (!rst_n) $fdisplay(event_fd, "%0d rst_fall", cycle);
    end else if (!rst_n) begin
      if (!rst_seen_low || !in_hw_reset) $fdisplay(event_fd, "%0d rst_fall", cycle);
      rst_seen_low = 1'b1;
      in_hw_reset  = 1'b1;
      if (any_ready) tb_top.fail("s_*_tready high while rst_n is low");
      if (pready) tb_top.fail("pready high while rst_n is low");
      if (irq) tb_top.fail("irq high while rst_n is low");
      rst_rise_cycle = cycle + 1;
    end else if (in_hw_reset && rst_seen_low) begin
      if (cycle == rst_rise_cycle) $fdisplay(event_fd, "%0d rst_rise", cycle);
      if (cycle < rst_rise_cycle + apb_ready_delay && pready) begin
        tb_top.fail($sformatf("pready high %0d cycles after rst_n rose, expected %0d",
                              cycle - rst_rise_cycle, apb_ready_delay));
      end
      // APB leaves reset on its own cycle, which may come before the lines'.
      if (cycle == rst_rise_cycle + apb_ready_delay) begin
        apb_hw_access = access[LINES];
        apb_status_wait = access[LINES] && !pwrite && paddr >= 16'h3000 && paddr < 16'h3400;
        apb_first_pending = access[LINES] && !apb_status_wait;
      end
      if (cycle < rst_rise_cycle + ready_delay) begin
        if (any_ready) begin
          tb_top.fail($sformatf("s_*_tready high %0d cycles after rst_n rose, expected %0d",
                                cycle - rst_rise_cycle, ready_delay));
        end
      end else if (!all_ready) begin
        tb_top.fail($sformatf("s_*_tready still low %0d cycles after rst_n rose, expected %0d",
                              cycle - rst_rise_cycle, ready_delay));
      end
    end

    // OUTPUTS KNOWN OUT OF RESET
    if (rst_n && !in_hw_reset) begin
      if ($isunknown({any_ready, all_ready, m_msg_tvalid, m_req_tvalid, pready, irq})) begin
        tb_top.fail("unknown value on a ready, valid or irq output");
      end
      if (psel && penable && pready && $isunknown(pslverr)) tb_top.fail("pslverr is unknown");
    end

    // INPUT READY
    if (cycle != 0 && any_ready != all_ready) tb_top.fail("s_*_tready differ between lines");

    if (ready_low && all_ready && rst_n) begin
      ready_low = 1'b0;
      if (ready_fall_in_hw) access[LINES] = apb_hw_access;
      $fdisplay(event_fd, "%0d reset_end %s %02h", cycle, ready_fall_in_hw ? "hw" : "dp", access);
      if (!ready_fall_in_hw && cycle - ready_fall_cycle != clear_cycles) begin
        tb_top.fail($sformatf("datapath reset held s_*_tready low %0d cycles, expected %0d",
                              cycle - ready_fall_cycle, clear_cycles));
      end
      if (require_access && go && (access[LINES-1:0] != '1 || (ready_fall_in_hw && !access[LINES])))
      begin
        tb_top.fail($sformatf("no access on every port in the first cycle after a reset (%02h)",
                              access));
      end
      if (!ready_fall_in_hw) begin
        apb_status_wait = access[LINES] && !pwrite && paddr >= 16'h3000 && paddr < 16'h3400;
        apb_first_pending = access[LINES] && !apb_status_wait;
      end
      in_hw_reset = 1'b0;
    end else if (!ready_low && !any_ready) begin
      ready_low = 1'b1;
      ready_fall_cycle = cycle;
      ready_fall_in_hw = !rst_n;
      if (rst_n) $fdisplay(event_fd, "%0d ready_fall", cycle);
    end
  end

endmodule
