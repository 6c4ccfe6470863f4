// Two-entry register slice with registered valid, ready and data.

module hfh_skid #(
    parameter integer WIDTH = 64
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             clear,
    input  wire             s_valid,
    output wire             s_ready,
    input  wire [WIDTH-1:0] s_data,
    output wire             m_valid,
    input  wire             m_ready,
    output wire [WIDTH-1:0] m_data
);

  reg              out_valid_q;
  reg  [WIDTH-1:0] out_data_q;
  reg              skid_valid_q;
  reg  [WIDTH-1:0] skid_data_q;
  reg              ready_q;

  wire             accept;
  wire             out_free;
  reg              out_valid_next;
  reg              skid_valid_next;

  assign accept   = s_valid & ready_q;
  assign out_free = m_ready | ~out_valid_q;

  always @* begin
    out_valid_next  = out_valid_q;
    skid_valid_next = skid_valid_q;
    if (out_free) begin
      out_valid_next  = skid_valid_q | accept;
      skid_valid_next = 1'b0;
    end else if (accept) begin
      skid_valid_next = 1'b1;
    end
  end

  // CONTROL
  // Ready is low in reset and clear, and rises at the first edge after them.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
      ready_q      <= 1'b0;
    end else if (clear) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
      ready_q      <= 1'b0;
    end else begin
      out_valid_q  <= out_valid_next;
      skid_valid_q <= skid_valid_next;
      ready_q      <= ~skid_valid_next;
    end
  end

  // DATA
  always @(posedge clk) begin
    if (out_free) begin
      if (skid_valid_q) begin
        out_data_q <= skid_data_q;
      end else if (accept) begin
        out_data_q <= s_data;
      end
    end else if (accept) begin
      skid_data_q <= s_data;
    end
  end

  assign s_ready = ready_q;
  assign m_valid = out_valid_q;
  assign m_data  = out_data_q;

endmodule
