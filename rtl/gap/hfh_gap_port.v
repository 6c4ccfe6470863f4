// Request and release ports of the gap unit, with the range bounds RAM.

module hfh_gap_port (
    clk,
    rst_n,
    clear,
    bounds_we,
    bounds_waddr,
    bounds_wdata,
    req_pending,
    req_retry,
    req_closing,
    rel_wait,
    rel_closing,
    gap_req_valid,
    gap_req_ready,
    gap_req_channel,
    gap_req_slot,
    gap_req_first,
    gap_req_count,
    gap_req_retry,
    gap_rel_valid,
    gap_rel_ready,
    gap_rel_channel,
    gap_rel_slot,
    req_index,
    req_done,
    rel_index,
    rel_done
);

  `include "hfh_defs.vh"
  `include "hfh_gap_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire clear;

  input wire bounds_we;
  input wire [HFH_GAP_IDX_W-1:0] bounds_waddr;
  input wire [HFH_GAP_BOUNDS_W-1:0] bounds_wdata;

  input wire [HFH_GAP_RANGES-1:0] req_pending;
  input wire [HFH_GAP_RANGES-1:0] req_retry;
  input wire req_closing;  // the offered request's range is closing
  input wire [HFH_GAP_RANGES-1:0] rel_wait;
  input wire rel_closing;

  output wire gap_req_valid;
  input wire gap_req_ready;
  output wire [HFH_CH_W-1:0] gap_req_channel;
  output wire [HFH_SEG_W-1:0] gap_req_slot;
  output wire [HFH_SEQ_W-1:0] gap_req_first;
  output wire [HFH_CNT_W-1:0] gap_req_count;
  output wire gap_req_retry;

  output wire gap_rel_valid;
  input wire gap_rel_ready;
  output wire [HFH_CH_W-1:0] gap_rel_channel;
  output wire [HFH_SEG_W-1:0] gap_rel_slot;

  output reg [HFH_GAP_IDX_W-1:0] req_index;
  output wire req_done;
  output reg [HFH_GAP_IDX_W-1:0] rel_index;
  output wire rel_done;

  // BOUNDS
  // Written by range events only, read by the request port only.
  wire                        bounds_re;
  wire [   HFH_GAP_IDX_W-1:0] bounds_raddr;
  wire [HFH_GAP_BOUNDS_W-1:0] bounds_rdata;

  hfh_ram_1r1w #(
      .WIDTH(HFH_GAP_BOUNDS_W),
      .DEPTH(HFH_GAP_RANGES)
  ) u_bounds (
      .clk  (clk),
      .we   (bounds_we),
      .waddr(bounds_waddr),
      .wdata(bounds_wdata),
      .re   (bounds_re),
      .raddr(bounds_raddr),
      .rdata(bounds_rdata)
  );

  // REQUEST PORT
  // One request at a time: pick a pending slot and read its bounds in the same cycle,
  // then offer it. A bounds write to the slot in that cycle makes the port read again.
  localparam [1:0] RQ_IDLE = 2'd0;
  localparam [1:0] RQ_READ = 2'd1;
  localparam [1:0] RQ_OFFER = 2'd2;

  reg  [              1:0] rq_state_q;
  reg  [HFH_GAP_IDX_W-1:0] rq_start_q;
  wire                     rq_found;
  wire [HFH_GAP_IDX_W-1:0] rq_pick;
  wire                     rq_pending = req_pending[req_index];
  wire                     rq_bounds_hit = bounds_we && (bounds_waddr == req_index);
  wire                     rq_pick_hit = bounds_we && (bounds_waddr == rq_pick);

  hfh_gap_pick u_req_pick (
      .request(req_pending),
      .start  (rq_start_q),
      .found  (rq_found),
      .index  (rq_pick)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_state_q <= RQ_IDLE;
      req_index  <= {HFH_GAP_IDX_W{1'b0}};
      rq_start_q <= {HFH_GAP_IDX_W{1'b0}};
    end else if (clear) begin
      rq_state_q <= RQ_IDLE;
      rq_start_q <= {HFH_GAP_IDX_W{1'b0}};
    end else begin
      case (rq_state_q)
        RQ_IDLE: begin
          if (rq_found) begin
            rq_state_q <= rq_pick_hit ? RQ_READ : RQ_OFFER;
            req_index  <= rq_pick;
            rq_start_q <= rq_pick + 1'b1;
          end
        end
        RQ_READ: begin
          if (!rq_pending) begin
            rq_state_q <= RQ_IDLE;
          end else if (!rq_bounds_hit) begin
            rq_state_q <= RQ_OFFER;
          end
        end
        RQ_OFFER: begin
          if (req_done || !rq_pending) begin
            rq_state_q <= RQ_IDLE;
          end else if (rq_bounds_hit) begin
            rq_state_q <= RQ_READ;
          end
        end
        default: rq_state_q <= RQ_IDLE;
      endcase
    end
  end

  wire rq_pick_read = (rq_state_q == RQ_IDLE) && rq_found && !rq_pick_hit;
  wire rq_read_again = (rq_state_q == RQ_READ) && !rq_bounds_hit;

  assign bounds_re       = rq_pick_read || rq_read_again;
  assign bounds_raddr    = (rq_state_q == RQ_IDLE) ? rq_pick : req_index;
  assign gap_req_valid   = (rq_state_q == RQ_OFFER) && rq_pending && !req_closing;
  assign req_done        = gap_req_valid & gap_req_ready;
  assign gap_req_channel = req_index[HFH_GAP_IDX_W-1:HFH_SEG_W];
  assign gap_req_slot    = req_index[HFH_SEG_W-1:0];
  assign gap_req_first   = bounds_rdata[HFH_GAP_BOUNDS_W-1:HFH_CNT_W];
  assign gap_req_count   = bounds_rdata[HFH_CNT_W-1:0];
  assign gap_req_retry   = req_retry[req_index];

  // RELEASE PORT
  reg                      rl_offer_q;
  reg  [HFH_GAP_IDX_W-1:0] rl_start_q;
  wire                     rl_found;
  wire [HFH_GAP_IDX_W-1:0] rl_pick;

  hfh_gap_pick u_rel_pick (
      .request(rel_wait),
      .start  (rl_start_q),
      .found  (rl_found),
      .index  (rl_pick)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rl_offer_q <= 1'b0;
      rel_index  <= {HFH_GAP_IDX_W{1'b0}};
      rl_start_q <= {HFH_GAP_IDX_W{1'b0}};
    end else if (clear) begin
      rl_offer_q <= 1'b0;
      rl_start_q <= {HFH_GAP_IDX_W{1'b0}};
    end else if (!rl_offer_q) begin
      if (rl_found) begin
        rl_offer_q <= 1'b1;
        rel_index  <= rl_pick;
        rl_start_q <= rl_pick + 1'b1;
      end
    end else if (rel_done || !rel_wait[rel_index]) begin
      rl_offer_q <= 1'b0;
    end
  end

  assign gap_rel_valid   = rl_offer_q && rel_wait[rel_index] && !rel_closing;
  assign rel_done        = gap_rel_valid & gap_rel_ready;
  assign gap_rel_channel = rel_index[HFH_GAP_IDX_W-1:HFH_SEG_W];
  assign gap_rel_slot    = rel_index[HFH_SEG_W-1:0];

endmodule
