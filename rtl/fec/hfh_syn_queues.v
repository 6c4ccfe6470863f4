// Header, frame-check and placement request queues of one staging ring.

module hfh_syn_queues (
    clk,
    rst_n,
    clear,
    hdr_valid,
    hdr_kind,
    hdr_channel,
    hdr_seq,
    hdr_count,
    hdr_plen,
    hdr_poff,
    hdr_fec,
    fc_valid,
    fc_bad,
    pkt_start,
    pkt_untracked,
    pkt_serial,
    hdr_serial,
    hq_pop,
    hdr_ptr,
    hdr_pair,
    hdr_place,
    hq_kind,
    hq_plen,
    hq_poff,
    hq_need,
    hq_cols,
    fc_pair,
    fq_bad,
    req_valid,
    req_ready,
    req_entry,
    req_kind,
    req_channel,
    req_seq,
    req_count,
    req_fec
);

  `include "hfh_defs.vh"

  localparam ENTRY_W = 3;
  localparam SERIAL_W = 4;
  localparam SERIALS = 16;
  localparam BEATS_W = 8;
  localparam DEPTH = 4;
  localparam REQ_W = ENTRY_W + HFH_KIND_W + HFH_CH_W + HFH_SEQ_W + HFH_CNT_W + 32;
  localparam HDR_W = HFH_KIND_W + HFH_CH_W + HFH_SEQ_W + HFH_CNT_W + HFH_PLEN_W + HFH_POFF_W + 32;
  localparam [BEATS_W-1:0] DATA_COLUMN_BEATS = 8'd184;

  input wire clk;
  input wire rst_n;
  input wire clear;

  input wire hdr_valid;
  input wire [HFH_KIND_W-1:0] hdr_kind;
  input wire [HFH_CH_W-1:0] hdr_channel;
  input wire [HFH_SEQ_W-1:0] hdr_seq;
  input wire [HFH_CNT_W-1:0] hdr_count;
  input wire [HFH_PLEN_W-1:0] hdr_plen;
  input wire [HFH_POFF_W-1:0] hdr_poff;
  input wire [31:0] hdr_fec;
  input wire fc_valid;
  input wire fc_bad;

  // Packets of the ring
  input wire pkt_start;  // first beat
  input wire pkt_untracked;  // found no free record
  output reg [SERIAL_W-1:0] pkt_serial;
  output reg [SERIAL_W-1:0] hdr_serial;
  input wire [ENTRY_W-1:0] hdr_ptr;

  // Header at the queue head
  output wire hq_pop;
  output wire hdr_pair;
  output wire hdr_place;
  output wire [HFH_KIND_W-1:0] hq_kind;
  output wire [HFH_PLEN_W-1:0] hq_plen;
  output wire [HFH_POFF_W-1:0] hq_poff;
  output wire [BEATS_W-1:0] hq_need;  // raw beats that hold the payload
  output wire [BEATS_W-1:0] hq_cols;  // column beats of the payload

  // Frame check at the queue head
  output wire fc_pair;
  output wire fq_bad;

  output wire req_valid;
  input wire req_ready;
  output wire [ENTRY_W-1:0] req_entry;
  output wire [HFH_KIND_W-1:0] req_kind;
  output wire [HFH_CH_W-1:0] req_channel;
  output wire [HFH_SEQ_W-1:0] req_seq;
  output wire [HFH_CNT_W-1:0] req_count;
  output wire [31:0] req_fec;

  // HEADER AND CHECK QUEUES
  wire [2:0] hq_fill;
  wire [2:0] fq_fill;
  wire [2:0] rq_fill;
  wire unused_counts = ^{hq_fill, fq_fill, rq_fill};
  wire hq_full;
  wire hq_empty;
  wire [HDR_W-1:0] hq_data;
  wire fq_full;
  wire fq_empty;
  wire fq_pop;

  hfh_fifo #(
      .WIDTH(HDR_W),
      .DEPTH(DEPTH)
  ) u_hdr_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .push     (hdr_valid & ~hq_full),
      .push_data({hdr_kind, hdr_channel, hdr_seq, hdr_count, hdr_plen, hdr_poff, hdr_fec}),
      .full     (hq_full),
      .pop      (hq_pop),
      .pop_data (hq_data),
      .empty    (hq_empty),
      .count    (hq_fill)
  );

  hfh_fifo #(
      .WIDTH(1),
      .DEPTH(DEPTH)
  ) u_fc_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .push     (fc_valid & ~fq_full),
      .push_data(fc_bad),
      .full     (fq_full),
      .pop      (fq_pop),
      .pop_data (fq_bad),
      .empty    (fq_empty),
      .count    (fq_fill)
  );

  wire [HFH_CH_W-1:0] hq_channel;
  wire [HFH_SEQ_W-1:0] hq_seq;
  wire [HFH_CNT_W-1:0] hq_count;
  wire [31:0] hq_fec;

  assign {hq_kind, hq_channel, hq_seq, hq_count, hq_plen, hq_poff, hq_fec} = hq_data;

  // PAIRING
  // A header or check pairs with the packet of its serial once that packet has started.
  reg [SERIAL_W-1:0] fc_serial;
  reg [SERIALS-1:0] untracked_hdr;
  reg [SERIALS-1:0] untracked_fc;
  wire hdr_started;
  wire fc_started;
  wire rq_full;

  assign hdr_started = (pkt_serial != hdr_serial);
  assign fc_started = (pkt_serial != fc_serial);
  assign hq_pop = ~hq_empty & hdr_started & (untracked_hdr[hdr_serial] | ~rq_full);
  assign fq_pop = ~fq_empty & fc_started;
  assign hdr_pair = hq_pop & ~untracked_hdr[hdr_serial];
  assign fc_pair = fq_pop & ~untracked_fc[fc_serial];
  assign hdr_place = hdr_pair & (hq_kind != HFH_KIND_DROP);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pkt_serial <= {SERIAL_W{1'b0}};
      hdr_serial <= {SERIAL_W{1'b0}};
      fc_serial <= {SERIAL_W{1'b0}};
      untracked_hdr <= {SERIALS{1'b0}};
      untracked_fc <= {SERIALS{1'b0}};
    end else if (clear) begin
      pkt_serial <= {SERIAL_W{1'b0}};
      hdr_serial <= {SERIAL_W{1'b0}};
      fc_serial <= {SERIAL_W{1'b0}};
      untracked_hdr <= {SERIALS{1'b0}};
      untracked_fc <= {SERIALS{1'b0}};
    end else begin
      if (pkt_start) begin
        pkt_serial <= pkt_serial + 4'd1;
        untracked_hdr[pkt_serial] <= pkt_untracked;
        untracked_fc[pkt_serial] <= pkt_untracked;
      end
      if (hq_pop) begin
        hdr_serial <= hdr_serial + 4'd1;
        untracked_hdr[hdr_serial] <= 1'b0;
      end
      if (fq_pop) begin
        fc_serial <= fc_serial + 4'd1;
        untracked_fc[fc_serial] <= 1'b0;
      end
    end
  end

  // PLACEMENT REQUESTS
  wire rq_empty;
  wire [REQ_W-1:0] rq_data;

  hfh_fifo #(
      .WIDTH(REQ_W),
      .DEPTH(DEPTH)
  ) u_req_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .push     (hdr_place),
      .push_data({hdr_ptr, hq_kind, hq_channel, hq_seq, hq_count, hq_fec}),
      .full     (rq_full),
      .pop      (req_valid & req_ready),
      .pop_data (rq_data),
      .empty    (rq_empty),
      .count    (rq_fill)
  );

  assign req_valid = ~rq_empty;
  assign {req_entry, req_kind, req_channel, req_seq, req_count, req_fec} = rq_data;

  // Raw beats and column beats of the payload
  // A data payload past column 1,471 would overlap the trailer, so its columns stop there.
  wire [HFH_PLEN_W+1:0] hq_raw_bytes;
  wire [HFH_PLEN_W+1:0] hq_col_bytes;

  assign hq_raw_bytes = {2'b00, hq_plen} + {{(HFH_PLEN_W - 1) {1'b0}}, hq_poff} + 13'd7;
  assign hq_col_bytes = {2'b00, hq_plen} + 13'd7;
  assign hq_need = hq_raw_bytes[BEATS_W+2:3];
  assign hq_cols = (hq_col_bytes[BEATS_W+2:3] > DATA_COLUMN_BEATS) ? DATA_COLUMN_BEATS :
      hq_col_bytes[BEATS_W+2:3];

  wire unused_bytes = ^{hq_raw_bytes[HFH_PLEN_W+1:BEATS_W+3], hq_raw_bytes[2:0],
                        hq_col_bytes[HFH_PLEN_W+1:BEATS_W+3], hq_col_bytes[2:0]};

endmodule
