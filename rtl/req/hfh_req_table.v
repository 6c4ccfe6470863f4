// Outstanding request table and reply matching of the request unit.

module hfh_req_table (
    clk,
    rst_n,
    clear,
    accept_valid,
    accept_index,
    rng_valid,
    rng_kind,
    rng_channel,
    rng_slot,
    chan_rst_valid,
    chan_rst_channel,
    chan_clear_valid,
    chan_clear_channel,
    rec_hdr_valid,
    rec_hdr_kind,
    rec_hdr_channel,
    rec_dec_valid,
    rec_dec_action,
    csr_req_retry,
    req_chan_open,
    reply_valid,
    reply_late
);

  `include "hfh_defs.vh"
  `include "hfh_regs.vh"

  localparam RANGES = HFH_CHANNELS * HFH_SEGMENTS;
  localparam INDEX_W = HFH_CH_W + HFH_SEG_W;
  localparam PAIR_W = HFH_KIND_W + HFH_CH_W;
  localparam PAIR_DEPTH = 4;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire accept_valid;
  input wire [INDEX_W-1:0] accept_index;
  input wire rng_valid;
  input wire [HFH_RNG_W-1:0] rng_kind;
  input wire [HFH_CH_W-1:0] rng_channel;
  input wire [HFH_SEG_W-1:0] rng_slot;
  input wire chan_rst_valid;
  input wire [HFH_CH_W-1:0] chan_rst_channel;
  input wire chan_clear_valid;
  input wire [HFH_CH_W-1:0] chan_clear_channel;
  input wire rec_hdr_valid;
  input wire [HFH_KIND_W-1:0] rec_hdr_kind;
  input wire [HFH_CH_W-1:0] rec_hdr_channel;
  input wire rec_dec_valid;
  input wire [HFH_ACT_W-1:0] rec_dec_action;
  input wire [HFH_REQ_RETRY_W-1:0] csr_req_retry;
  output reg [HFH_CHANNELS-1:0] req_chan_open;
  output reg reply_valid;
  output reg reply_late;

  // HEADER AND DECISION PAIRING
  // The arbiter decides the recovery line's headers in order, so a small FIFO of
  // header kinds and channels pairs each decision with its header.
  wire              pair_full;
  wire              pair_empty;
  wire [PAIR_W-1:0] pair_data;
  wire [       2:0] pair_count;

  hfh_fifo #(
      .WIDTH(PAIR_W),
      .DEPTH(PAIR_DEPTH)
  ) u_pair (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .push     (rec_hdr_valid),
      .push_data({rec_hdr_kind, rec_hdr_channel}),
      .full     (pair_full),
      .pop      (rec_dec_valid),
      .pop_data (pair_data),
      .empty    (pair_empty),
      .count    (pair_count)
  );

  wire [HFH_KIND_W-1:0] pair_kind = pair_data[PAIR_W-1:HFH_CH_W];
  wire [HFH_CH_W-1:0] pair_channel = pair_data[HFH_CH_W-1:0];
  wire reply_data = rec_dec_valid && !pair_empty && (pair_kind == HFH_KIND_DATA);
  wire reply_taken = reply_data && (rec_dec_action != HFH_ACT_DISCARD);
  wire reply_dropped = reply_data && (rec_dec_action == HFH_ACT_DISCARD);

  // LINGER SWEEP
  // A closed request lingers for one to two REQ_RETRY periods, so a reply that
  // arrives after the range was filled still finds it and counts as late.
  reg [HFH_REQ_RETRY_W-1:0] sweep_count_q;
  reg sweep_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_count_q <= {HFH_REQ_RETRY_W{1'b0}};
      sweep_q       <= 1'b0;
    end else if (clear) begin
      sweep_count_q <= {HFH_REQ_RETRY_W{1'b0}};
      sweep_q       <= 1'b0;
    end else if (sweep_count_q >= csr_req_retry) begin
      sweep_count_q <= {HFH_REQ_RETRY_W{1'b0}};
      sweep_q       <= 1'b1;
    end else begin
      sweep_count_q <= sweep_count_q + 1'b1;
      sweep_q       <= 1'b0;
    end
  end

  // ENTRIES
  // One entry per range slot, open from the request until the range closes, then
  // lingering.
  reg [RANGES-1:0] open_q;
  reg [RANGES-1:0] late_q;
  reg [RANGES-1:0] mark_q;
  reg [HFH_CHANNELS-1:0] channel_busy;
  integer ci;

  always @* begin
    for (ci = 0; ci < HFH_CHANNELS; ci = ci + 1) begin
      channel_busy[ci] = |(open_q[ci*HFH_SEGMENTS+:HFH_SEGMENTS] |
          late_q[ci*HFH_SEGMENTS+:HFH_SEGMENTS]);
    end
  end

  wire range_close = rng_valid && (rng_kind == HFH_RNG_CLOSE);
  wire [INDEX_W-1:0] close_index = {rng_channel, rng_slot};

  genvar gi;
  generate
    for (gi = 0; gi < RANGES; gi = gi + 1) begin : g_entry
      localparam [INDEX_W-1:0] INDEX = gi;
      localparam [HFH_CH_W-1:0] CHANNEL = INDEX[INDEX_W-1:HFH_SEG_W];
      wire withdraw = (chan_rst_valid && (chan_rst_channel == CHANNEL)) ||
          (chan_clear_valid && (chan_clear_channel == CHANNEL));
      wire answered = reply_dropped && (pair_channel == CHANNEL);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          open_q[gi] <= 1'b0;
          late_q[gi] <= 1'b0;
          mark_q[gi] <= 1'b0;
        end else if (clear || withdraw) begin
          open_q[gi] <= 1'b0;
          late_q[gi] <= 1'b0;
          mark_q[gi] <= 1'b0;
        end else if (accept_valid && (accept_index == gi)) begin
          open_q[gi] <= 1'b1;
          late_q[gi] <= 1'b0;
          mark_q[gi] <= 1'b0;
        end else if (range_close && (close_index == gi) && open_q[gi]) begin
          open_q[gi] <= 1'b0;
          late_q[gi] <= 1'b1;
          mark_q[gi] <= 1'b0;
        end else if (answered) begin
          late_q[gi] <= 1'b0;
        end else if (sweep_q && late_q[gi]) begin
          late_q[gi] <= ~mark_q[gi];
          mark_q[gi] <= 1'b1;
        end
      end
    end
  endgenerate

  // OUTPUTS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_chan_open <= {HFH_CHANNELS{1'b0}};
      reply_valid   <= 1'b0;
      reply_late    <= 1'b0;
    end else begin
      req_chan_open <= clear ? {HFH_CHANNELS{1'b0}} : channel_busy;
      reply_valid   <= reply_taken & channel_busy[pair_channel] & ~clear;
      reply_late    <= reply_dropped & channel_busy[pair_channel] & ~clear;
    end
  end

  wire unused_pair = &{1'b0, pair_full, pair_count};

endmodule
