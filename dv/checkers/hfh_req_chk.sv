// Request frame, rate, reset and reply pairing rules of hfh_req.

module hfh_req_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        clear,
    input logic        quiesce,
    input logic        gap_req_valid,
    input logic        gap_req_ready,
    input logic [63:0] m_req_tdata,
    input logic [ 7:0] m_req_tkeep,
    input logic        m_req_tlast,
    input logic        m_req_tvalid,
    input logic        m_req_tready,
    input logic        req_idle,
    input logic [15:0] csr_req_rate,
    input logic        rec_hdr_valid,
    input logic        rec_dec_valid,
    input logic        pair_full,
    input logic        pair_empty
);

  localparam int FRAME_BEATS = 8;

  // STREAM RULES
  hfh_axis_chk #(
      .DATA_W    (64),
      .CHECK_KEEP(1'b1)
  ) u_stream (
      .clk   (clk),
      .rst_n (rst_n),
      .clear (1'b0),
      .tvalid(m_req_tvalid),
      .tready(m_req_tready),
      .tdata (m_req_tdata),
      .tkeep (m_req_tkeep),
      .tlast (m_req_tlast),
      .tuser (1'b0),
      .tid   (1'b0)
  );

  // FRAME SHAPE
  // Every frame is 62 bytes: seven full beats and a last beat of six bytes.
  int beat;
  int since_start;
  bit started;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat        <= 0;
      since_start <= 0;
      started     <= 1'b0;
    end else begin
      if (since_start < 1 << 20) since_start <= since_start + 1;
      if (m_req_tvalid && m_req_tready) begin
        beat <= m_req_tlast ? 0 : beat + 1;
        if (beat == 0) begin
          since_start <= 1;
          started     <= 1'b1;
        end
      end
    end
  end

  a_keep_full :
  assert property (@(posedge clk) disable iff (!rst_n) (m_req_tvalid && !m_req_tlast) |-> m_req_tkeep == 8'hFF)
  else $error("%m: TKEEP %h before the last beat", m_req_tkeep);

  a_last_keep :
  assert property (@(posedge clk) disable iff (!rst_n) (m_req_tvalid && m_req_tlast) |-> m_req_tkeep == 8'h3F)
  else $error("%m: last beat TKEEP %h", m_req_tkeep);

  a_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n) m_req_tvalid |-> (m_req_tlast == (beat == FRAME_BEATS - 1)))
  else $error("%m: TLAST on beat %0d", beat);

  // RATE
  a_rate :
  assert property (@(posedge clk) disable iff (!rst_n)
      (m_req_tvalid && m_req_tready && beat == 0 && started) |-> since_start >= csr_req_rate)
  else
    $error(
        "%m: frame start %0d cycles after the previous one, REQ_RATE %0d", since_start, csr_req_rate
    );

  // DATAPATH RESET
  // A frame in progress is finished, no frame starts while quiesce is high, and
  // nothing is sent in the clear.
  // A frame starts after an idle cycle or right behind the last beat of the previous one.
  a_no_start_quiesce :
  assert property (@(posedge clk) disable iff (!rst_n)
      (m_req_tvalid && beat == 0 && (!$past(m_req_tvalid) || $past(m_req_tvalid && m_req_tready && m_req_tlast)))
      |-> !$past(quiesce))
  else $error("%m: frame started during a datapath reset");

  a_idle_frame :
  assert property (@(posedge clk) disable iff (!rst_n) (beat != 0) |-> !req_idle)
  else $error("%m: req_idle high inside a frame");

  a_idle_valid :
  assert property (@(posedge clk) disable iff (!rst_n) !req_idle |-> m_req_tvalid)
  else $error("%m: req_idle low without a frame on the port");

  a_clear_idle :
  assert property (@(posedge clk) disable iff (!rst_n) clear |-> !m_req_tvalid && !gap_req_ready)
  else $error("%m: request port active in the clear");

  // REPLY PAIRING
  a_pair_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || clear) rec_hdr_valid |-> !pair_full || rec_dec_valid)
  else $error("%m: recovery header with the pairing FIFO full");

  a_pair_underflow :
  assert property (@(posedge clk) disable iff (!rst_n || clear) rec_dec_valid |-> !pair_empty)
  else $error("%m: recovery decision without a header");

  c_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) m_req_tvalid && !m_req_tready);
  c_gap_wait :
  cover property (@(posedge clk) disable iff (!rst_n) gap_req_valid && !gap_req_ready);

endmodule

bind hfh_req hfh_req_chk u_hfh_req_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .clear        (clear),
    .quiesce      (quiesce),
    .gap_req_valid(gap_req_valid),
    .gap_req_ready(gap_req_ready),
    .m_req_tdata  (m_req_tdata),
    .m_req_tkeep  (m_req_tkeep),
    .m_req_tlast  (m_req_tlast),
    .m_req_tvalid (m_req_tvalid),
    .m_req_tready (m_req_tready),
    .req_idle     (req_idle),
    .csr_req_rate (csr_req_rate),
    .rec_hdr_valid(rec_hdr_valid),
    .rec_dec_valid(rec_dec_valid),
    .pair_full    (u_table.pair_full),
    .pair_empty   (u_table.pair_empty)
);
