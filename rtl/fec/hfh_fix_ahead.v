// Suspect word read-ahead of the correction datapath for the slot that holds it.

module hfh_fix_ahead (
    clk,
    rst_n,
    clear,
    target_valid,
    target_slot,
    target_gen,
    target_sus_word,
    ahead_slot,
    ahead_row,
    sus_rd_valid,
    sus_rd_ready,
    sus_rd_row,
    sus_rd_word,
    sus_rsp_valid,
    sus_rsp_data,
    ahead_ready,
    ahead_head,
    ahead_pop,
    ahead_busy
);

  `include "hfh_defs.vh"
  `include "hfh_fec_defs.vh"

  localparam SUS_W = HFH_HOLD_WORD_W;
  localparam SUS_LAST = HFH_SUS_WORDS - 1;
  localparam DEPTH = 4;  // suspect words read ahead
  localparam CNT_W = 3;
  localparam IDX_W = HFH_SUS_WORD_IDX_W;

  input wire clk;
  input wire rst_n;
  input wire clear;

  // Position the datapath holds, when it is a suspect
  input wire target_valid;
  input wire [HFH_SLOT_W-1:0] target_slot;
  input wire target_gen;
  input wire [IDX_W-1:0] target_sus_word;  // suspect word of the target's next word
  output reg [HFH_SLOT_W-1:0] ahead_slot;
  input wire [HFH_FEC_SUS_IDX_W-1:0] ahead_row;  // row index of the position of ahead_slot

  output reg sus_rd_valid;
  input wire sus_rd_ready;
  output reg [HFH_SUS_ROW_W-1:0] sus_rd_row;
  output reg [IDX_W-1:0] sus_rd_word;
  input wire sus_rsp_valid;
  input wire [SUS_W-1:0] sus_rsp_data;

  output wire ahead_ready;  // the head word belongs to the target
  output wire [SUS_W-1:0] ahead_head;
  input wire ahead_pop;
  output wire ahead_busy;

  // READ-AHEAD STATE
  // When the target slot or its position changes the queue is flushed, and responses still
  // due are dropped as they arrive, because responses come back in request order.
  reg active;
  reg gen;
  reg [IDX_W-1:0] next_word;
  reg [CNT_W-1:0] outstanding;
  reg [CNT_W-1:0] stale;  // oldest outstanding responses to drop
  reg request_stale;  // the pending request belongs to a flushed position
  wire flush;
  wire start;
  wire accept;
  wire load;
  wire keep;
  wire queue_full;
  wire queue_empty;
  wire [CNT_W-1:0] queue_count;
  wire [CNT_W:0] credit;

  assign flush = active && (!target_valid || (ahead_slot != target_slot) || (gen != target_gen));
  assign start = !active && target_valid;
  assign accept = sus_rd_valid && sus_rd_ready;
  assign credit = {1'b0, outstanding} + {1'b0, queue_count} + {3'd0, sus_rd_valid};
  assign load = active && !flush && (next_word <= SUS_LAST[IDX_W-1:0]) &&
      (!sus_rd_valid || accept) && (credit < DEPTH);
  assign keep = sus_rsp_valid && (stale == 0) && !flush;
  assign ahead_ready = active && !flush && !queue_empty;
  assign ahead_busy = active || sus_rd_valid || (outstanding != 0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active        <= 1'b0;
      ahead_slot    <= {HFH_SLOT_W{1'b0}};
      gen           <= 1'b0;
      next_word     <= {IDX_W{1'b0}};
      outstanding   <= {CNT_W{1'b0}};
      stale         <= {CNT_W{1'b0}};
      sus_rd_valid  <= 1'b0;
      request_stale <= 1'b0;
    end else if (clear) begin
      active        <= 1'b0;
      ahead_slot    <= {HFH_SLOT_W{1'b0}};
      gen           <= 1'b0;
      next_word     <= {IDX_W{1'b0}};
      outstanding   <= {CNT_W{1'b0}};
      stale         <= {CNT_W{1'b0}};
      sus_rd_valid  <= 1'b0;
      request_stale <= 1'b0;
    end else begin
      outstanding <= outstanding + {2'd0, accept} - {2'd0, sus_rsp_valid};

      // Stale responses are always the oldest outstanding ones
      if (flush) begin
        stale <= outstanding + {2'd0, accept} - {2'd0, sus_rsp_valid};
      end else begin
        stale <= stale + {2'd0, accept && request_stale} - {2'd0, sus_rsp_valid && (stale != 0)};
      end

      if (flush) begin
        active <= 1'b0;
      end else if (start) begin
        active     <= 1'b1;
        ahead_slot <= target_slot;
        gen        <= target_gen;
        next_word  <= target_sus_word;
      end else if (load) begin
        next_word <= next_word + 1'b1;
      end

      // A request stays up until it is taken, even when its position was flushed
      if (load) begin
        sus_rd_valid  <= 1'b1;
        request_stale <= 1'b0;
      end else if (accept) begin
        sus_rd_valid  <= 1'b0;
        request_stale <= 1'b0;
      end else if (flush && sus_rd_valid) begin
        request_stale <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (load) begin
      sus_rd_row  <= {ahead_slot, ahead_row};
      sus_rd_word <= next_word;
    end
  end

  // RESPONSE QUEUE
  hfh_fifo #(
      .WIDTH(SUS_W),
      .DEPTH(DEPTH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear || flush),
      .push     (keep),
      .push_data(sus_rsp_data),
      .full     (queue_full),
      .pop      (ahead_pop),
      .pop_data (ahead_head),
      .empty    (queue_empty),
      .count    (queue_count)
  );

  wire unused_ahead = queue_full;

endmodule
