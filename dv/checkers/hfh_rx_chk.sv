module hfh_rx_chk #(
    parameter int LINE = 0,
    parameter int HDR_LAT = 3
) (
    input logic        clk,
    input logic        rst_n,
    input logic        clear,
    input logic        s_tvalid,
    input logic        s_tready,
    input logic        s_tlast,
    input logic        rx_beat_valid,
    input logic [63:0] rx_beat_data,
    input logic [ 7:0] rx_beat_keep,
    input logic        rx_beat_first,
    input logic        rx_beat_last,
    input logic        rx_hdr_valid,
    input logic [ 2:0] rx_hdr_kind,
    input logic [ 5:0] rx_hdr_channel,
    input logic [79:0] rx_hdr_session,
    input logic [63:0] rx_hdr_seq,
    input logic [15:0] rx_hdr_count,
    input logic [10:0] rx_hdr_plen,
    input logic [ 2:0] rx_hdr_poff,
    input logic [63:0] rx_hdr_time,
    input logic [ 3:0] rx_hdr_tag,
    input logic [31:0] rx_hdr_fec,
    input logic        rx_fc_valid,
    input logic        rx_fc_bad,
    input logic [ 3:0] rx_fc_tag,
    input logic [13:0] rx_event
);

  // TRACKING
  logic               open_q;  // header sent, frame check pending
  logic [        3:0] open_tag_q;
  logic               in_packet_q;  // between a first beat and its last beat
  logic [        7:0] firsts_q;
  logic [        7:0] headers_q;
  logic [HDR_LAT-1:0] tlast_q;  // input last-beat handshakes, newest in bit 0

  wire                last_in = s_tvalid && s_tready && s_tlast;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q      <= 1'b0;
      open_tag_q  <= '0;
      in_packet_q <= 1'b0;
      firsts_q    <= '0;
      headers_q   <= '0;
      tlast_q     <= '0;
    end else if (clear) begin
      open_q      <= 1'b0;
      in_packet_q <= 1'b0;
      firsts_q    <= '0;
      headers_q   <= '0;
      tlast_q     <= '0;
    end else begin
      if (rx_hdr_valid && !rx_fc_valid) begin
        open_q     <= 1'b1;
        open_tag_q <= rx_hdr_tag;
      end else if (rx_fc_valid) begin
        open_q <= 1'b0;
      end
      if (rx_beat_valid) in_packet_q <= !rx_beat_last;
      firsts_q  <= firsts_q + 8'(rx_beat_valid && rx_beat_first);
      headers_q <= headers_q + 8'(rx_hdr_valid);
      tlast_q   <= {tlast_q[HDR_LAT-2:0], last_in};
    end
  end

  // INPUT
  // The ready is a flop. A reset that is low from time 0 has no falling edge, so the
  // flop is cleared only by the first clock edge in reset, and the rule starts there.
  logic reset_edge_seen_q = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) reset_edge_seen_q <= 1'b1;
  end

  a_ready_reset :
  assert property (@(posedge clk) (!rst_n && reset_edge_seen_q) |-> !s_tready)
  else $error("hfh_rx line %0d: s_tready high in reset", LINE);

  a_ready_clear :
  assert property (@(posedge clk) disable iff (!rst_n) clear |-> !s_tready)
  else $error("hfh_rx line %0d: s_tready high during clear", LINE);

  // HEADER AND FRAME CHECK PAIRING
  a_header_pending :
  assert property (@(posedge clk) disable iff (!rst_n || clear) rx_hdr_valid |-> !open_q)
  else $error("hfh_rx line %0d: header record while the previous frame check is pending", LINE);

  a_check_tag :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      rx_fc_valid |-> (open_q && rx_fc_tag == open_tag_q) || (rx_hdr_valid && rx_fc_tag == rx_hdr_tag))
  else $error("hfh_rx line %0d: frame check without its header record", LINE);

  a_check_after_last :
  assert property (@(posedge clk) disable iff (!rst_n || clear) rx_fc_valid |-> tlast_q[HDR_LAT-1])
  else $error("hfh_rx line %0d: frame check not %0d cycles after a last beat", LINE, HDR_LAT);

  a_check_due :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      tlast_q[HDR_LAT-1] && (open_q || rx_hdr_valid) |-> rx_fc_valid)
  else $error("hfh_rx line %0d: frame check missing after the last beat", LINE);

  // BEATS
  a_first_once :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      rx_beat_valid |-> (rx_beat_first == !in_packet_q))
  else $error("hfh_rx line %0d: first flag not on exactly the first beat of a packet", LINE);

  a_first_header :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      rx_beat_valid && rx_beat_first |-> firsts_q == headers_q)
  else $error("hfh_rx line %0d: packet started before the previous header record", LINE);

  a_header_first :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      rx_hdr_valid |-> firsts_q + 8'(rx_beat_valid && rx_beat_first) == headers_q + 8'd1)
  else $error("hfh_rx line %0d: header record without exactly one first beat", LINE);

  a_check_packet_end :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      rx_fc_valid |-> rx_beat_valid && rx_beat_last)
  else $error("hfh_rx line %0d: frame check not with the packet's last beat", LINE);

  // KNOWN VALUES
  a_known_control :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {rx_beat_valid, rx_hdr_valid, rx_fc_valid, rx_event, s_tready}
  ))
  else $error("hfh_rx line %0d: unknown control output", LINE);

  a_known_beat :
  assert property (@(posedge clk) disable iff (!rst_n) rx_beat_valid |-> !$isunknown(
      {rx_beat_data, rx_beat_keep, rx_beat_first, rx_beat_last}
  ))
  else $error("hfh_rx line %0d: unknown beat", LINE);

  a_known_header :
  assert property (@(posedge clk) disable iff (!rst_n) rx_hdr_valid |-> !$isunknown(
      {
        rx_hdr_kind,
        rx_hdr_channel,
        rx_hdr_session,
        rx_hdr_seq,
        rx_hdr_count,
        rx_hdr_plen,
        rx_hdr_poff,
        rx_hdr_time,
        rx_hdr_tag,
        rx_hdr_fec
      }
  ))
  else $error("hfh_rx line %0d: unknown header field", LINE);

  a_known_check :
  assert property (@(posedge clk) disable iff (!rst_n) rx_fc_valid |-> !$isunknown(
      {rx_fc_bad, rx_fc_tag}
  ))
  else $error("hfh_rx line %0d: unknown frame check", LINE);

endmodule

bind hfh_rx hfh_rx_chk #(
    .LINE   (LINE),
    .HDR_LAT(HFH_RX_HDR_LAT)
) u_hfh_rx_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .clear         (clear),
    .s_tvalid      (s_tvalid),
    .s_tready      (s_tready),
    .s_tlast       (s_tlast),
    .rx_beat_valid (rx_beat_valid),
    .rx_beat_data  (rx_beat_data),
    .rx_beat_keep  (rx_beat_keep),
    .rx_beat_first (rx_beat_first),
    .rx_beat_last  (rx_beat_last),
    .rx_hdr_valid  (rx_hdr_valid),
    .rx_hdr_kind   (rx_hdr_kind),
    .rx_hdr_channel(rx_hdr_channel),
    .rx_hdr_session(rx_hdr_session),
    .rx_hdr_seq    (rx_hdr_seq),
    .rx_hdr_count  (rx_hdr_count),
    .rx_hdr_plen   (rx_hdr_plen),
    .rx_hdr_poff   (rx_hdr_poff),
    .rx_hdr_time   (rx_hdr_time),
    .rx_hdr_tag    (rx_hdr_tag),
    .rx_hdr_fec    (rx_hdr_fec),
    .rx_fc_valid   (rx_fc_valid),
    .rx_fc_bad     (rx_fc_bad),
    .rx_fc_tag     (rx_fc_tag),
    .rx_event      (rx_event)
);
