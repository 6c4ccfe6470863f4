// Hold channel-reset walk: frees every packet of a reset channel's segments.

module hfh_hold_walk (
    clk,
    rst_n,
    clear,
    walk_valid,
    walk_ready,
    walk_mask,
    walk_head,
    walk_tail,
    offer_idle,
    busy,
    head_read,
    link_read,
    link_handle,
    link_rdata,
    free_valid,
    free_busy,
    free_ready,
    free_handle
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hfh_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam H_W = HFH_HANDLE_W;
  localparam K = HFH_SEGMENTS;
  localparam K_W = HFH_SEG_W;

  input wire clk;
  input wire rst_n;
  input wire clear;

  // SEGMENTS OF THE RESET CHANNEL
  input wire walk_valid;
  output wire walk_ready;
  input wire [K-1:0] walk_mask;
  input wire [K*H_W-1:0] walk_head;
  input wire [K*H_W-1:0] walk_tail;
  input wire offer_idle;  // the offer engine starts nothing while a walk runs
  output wire busy;

  // LINK READ PORT, SHARED WITH HEAD READS
  input wire head_read;
  output wire link_read;
  output wire [H_W-1:0] link_handle;
  input wire [H_W-1:0] link_rdata;

  // FREES
  output wire free_valid;
  input wire free_busy;  // the offer engine's own free goes first
  input wire free_ready;
  output wire [H_W-1:0] free_handle;

  // Each segment is followed from its head, one link read per packet.
  reg [H_W-1:0] walk_data_q;
  reg [H_W-1:0] walk_handle_q;

  assign link_handle = walk_handle_q;

  localparam W_W = 3;
  localparam [W_W-1:0] W_IDLE = 3'd0;
  localparam [W_W-1:0] W_PICK = 3'd1;
  localparam [W_W-1:0] W_FREE = 3'd2;
  localparam [W_W-1:0] W_READ = 3'd3;
  localparam [W_W-1:0] W_WAIT = 3'd4;
  localparam [W_W-1:0] W_DATA = 3'd5;

  reg [W_W-1:0] walk_q;
  reg [K-1:0] walk_left_q;
  reg [K*H_W-1:0] walk_heads_q;
  reg [K*H_W-1:0] walk_tails_q;
  reg [K_W-1:0] walk_seg_q;
  reg [K_W-1:0] walk_first_seg;

  always @* begin : b_walk_pick
    integer k;

    walk_first_seg = {K_W{1'b0}};
    for (k = K - 1; k >= 0; k = k - 1) begin
      if (walk_left_q[k]) begin
        walk_first_seg = k[K_W-1:0];
      end
    end
  end

  assign busy = walk_q != W_IDLE;
  assign walk_ready = walk_q == W_IDLE && offer_idle;
  assign link_read = walk_q == W_READ && !head_read;
  assign free_valid = walk_q == W_FREE;
  assign free_handle = walk_handle_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_q <= W_IDLE;
      walk_left_q <= {K{1'b0}};
    end else if (clear) begin
      walk_q <= W_IDLE;
      walk_left_q <= {K{1'b0}};
    end else begin
      case (walk_q)
        W_IDLE: begin
          if (walk_valid && walk_ready && |walk_mask) begin
            walk_left_q <= walk_mask;
            walk_q <= W_PICK;
          end
        end
        W_PICK: begin
          if (|walk_left_q) begin
            walk_left_q[walk_first_seg] <= 1'b0;
            walk_q <= W_FREE;
          end else begin
            walk_q <= W_IDLE;
          end
        end
        W_FREE: begin
          if (!free_busy && free_ready) begin
            walk_q <= (walk_handle_q == walk_tails_q[walk_seg_q*H_W+:H_W]) ? W_PICK : W_READ;
          end
        end
        W_READ: begin
          if (link_read) begin
            walk_q <= W_WAIT;
          end
        end
        W_WAIT: begin
          walk_q <= W_DATA;
        end
        default: begin
          walk_q <= W_FREE;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (walk_q == W_IDLE && walk_valid && walk_ready) begin
      walk_heads_q <= walk_head;
      walk_tails_q <= walk_tail;
    end
    if (walk_q == W_PICK) begin
      walk_seg_q <= walk_first_seg;
      walk_handle_q <= walk_heads_q[walk_first_seg*H_W+:H_W];
    end
    if (walk_q == W_DATA) begin
      walk_handle_q <= walk_data_q;
    end
    if (walk_q == W_WAIT) begin
      walk_data_q <= link_rdata;
    end
  end

endmodule
