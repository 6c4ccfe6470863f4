// Suspect copier: the column beats of a bad copy from its ring into a hold-store row.

module hfh_syn_sus (
    clk,
    rst_n,
    clear,
    copy_valid,
    copy_ready,
    copy_data,
    ring_busy,
    ring_entry,
    ring_rd_valid,
    ring_rd_t,
    ring_rd_grant,
    ring_plen,
    ring_poff,
    ring_parity,
    ring_need,
    ring_count,
    ring_ended,
    ring_dead,
    ring_trailer,
    ring_data,
    release_valid,
    release_entry,
    row_done_valid,
    row_done_row,
    row_done_stored,
    row_done_usable,
    sus_wr_valid,
    sus_wr_ready,
    sus_wr_row,
    sus_wr_data,
    sus_wr_last,
    sus_done_valid,
    sus_done_row,
    sus_done_ok
);

  `include "hfh_defs.vh"

  localparam LINES = 3;
  localparam LINE_W = 2;
  localparam ENTRY_W = 3;
  localparam BEATS_W = 8;
  localparam TRAILER_W = 48;
  localparam ROW_W = HFH_SUS_ROW_W;
  localparam COPY_W = ENTRY_W + ROW_W + 1;
  localparam WORD_W = HFH_SYN_WORD_IDX_W;
  localparam OUT_W = HFH_DATA_W + ROW_W + 1;
  localparam OUT_DEPTH = 4;
  localparam [BEATS_W-1:0] LAST_STEP = 8'd185;
  localparam [BEATS_W-1:0] TRAILER_BEAT = 8'd184;

  // Copier states
  localparam ST_W = 2;
  localparam [ST_W-1:0] ST_IDLE = 2'd0;
  localparam [ST_W-1:0] ST_COPY = 2'd1;
  localparam [ST_W-1:0] ST_DRAIN = 2'd2;  // last beats leaving the pipeline
  localparam [ST_W-1:0] ST_DONE = 2'd3;  // waiting for the store's answer

  input wire clk;
  input wire rst_n;
  input wire clear;

  input wire [LINES-1:0] copy_valid;
  output reg [LINES-1:0] copy_ready;
  input wire [LINES*COPY_W-1:0] copy_data;

  output reg [LINES-1:0] ring_busy;
  output wire [LINES*ENTRY_W-1:0] ring_entry;
  output reg [LINES-1:0] ring_rd_valid;
  output wire [LINES*BEATS_W-1:0] ring_rd_t;
  input wire [LINES-1:0] ring_rd_grant;
  input wire [LINES*HFH_PLEN_W-1:0] ring_plen;
  input wire [LINES*HFH_POFF_W-1:0] ring_poff;
  input wire [LINES-1:0] ring_parity;
  input wire [LINES*BEATS_W-1:0] ring_need;
  input wire [LINES*BEATS_W-1:0] ring_count;
  input wire [LINES-1:0] ring_ended;
  input wire [LINES-1:0] ring_dead;
  input wire [LINES*TRAILER_W-1:0] ring_trailer;
  input wire [LINES*HFH_DATA_W-1:0] ring_data;

  output reg [LINES-1:0] release_valid;
  output wire [LINES*ENTRY_W-1:0] release_entry;

  output reg row_done_valid;
  output reg [ROW_W-1:0] row_done_row;
  output reg row_done_stored;
  output reg row_done_usable;

  output wire sus_wr_valid;
  input wire sus_wr_ready;
  output wire [ROW_W-1:0] sus_wr_row;
  output wire [HFH_DATA_W-1:0] sus_wr_data;
  output wire sus_wr_last;

  input wire sus_done_valid;
  input wire [ROW_W-1:0] sus_done_row;
  input wire sus_done_ok;


  reg [ST_W-1:0] state;
  reg [LINE_W-1:0] line;
  reg [ENTRY_W-1:0] entry;
  reg [ROW_W-1:0] row;
  reg [BEATS_W-1:0] step;
  reg broken;
  reg [LINE_W-1:0] rr_next;

  assign ring_entry = {LINES{entry}};
  assign release_entry = {LINES{entry}};

  // Entry of the active copy
  wire [HFH_PLEN_W-1:0] plen;
  wire [HFH_POFF_W-1:0] poff;
  wire parity;
  wire [BEATS_W-1:0] need;
  wire [BEATS_W-1:0] count;
  wire ended;
  wire dead;
  wire [TRAILER_W-1:0] trailer;

  assign plen = ring_plen[line*HFH_PLEN_W+:HFH_PLEN_W];
  assign poff = ring_poff[line*HFH_POFF_W+:HFH_POFF_W];
  assign parity = ring_parity[line];
  assign need = ring_need[line*BEATS_W+:BEATS_W];
  assign count = ring_count[line*BEATS_W+:BEATS_W];
  assign ended = ring_ended[line];
  assign dead = ring_dead[line];
  assign trailer = ring_trailer[line*TRAILER_W+:TRAILER_W];

  // OUTPUT QUEUE
  localparam OUT_DEPTH_W = 2;
  wire out_full;
  wire out_empty;
  wire [OUT_DEPTH_W:0] out_count;
  wire out_push;
  wire [OUT_W-1:0] out_word;
  wire [OUT_W-1:0] out_head;

  hfh_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .push     (out_push),
      .push_data(out_word),
      .full     (out_full),
      .pop      (sus_wr_valid & sus_wr_ready),
      .pop_data (out_head),
      .empty    (out_empty),
      .count    (out_count)
  );

  assign sus_wr_valid = ~out_empty;
  assign {sus_wr_row, sus_wr_last, sus_wr_data} = out_head;

  // STEP ISSUE
  // Step t reads raw beat t and emits column beat t - 1, as in the engine. Column beats
  // past the payload of a data copy are zero, and beat 184 is its trailer.
  // A step goes on without waiting for the ring's grant, which is registered with the step
  // to keep the engine's line pick off the step register. A read that the engine took is
  // dropped in stage 1 and issued again in the next cycle.
  reg c1_valid;
  reg c1_read;
  reg c1_granted;
  reg [BEATS_W-1:0] c1_step;
  reg [WORD_W-1:0] c1_word;
  reg c1_emit;
  reg c1_trailer;
  reg c1_last;
  reg c2_valid;
  reg [HFH_DATA_W-1:0] c2_raw;
  reg [WORD_W-1:0] c2_word;
  reg c2_emit;
  reg c2_trailer;
  reg c2_last;
  reg [HFH_DATA_W-1:0] prev_raw;

  wire denied;
  wire [BEATS_W-1:0] issue;
  wire copying;
  wire [2:0] in_flight;
  wire room;
  wire step_is_trailer;
  wire step_wants_read;
  wire step_can_read;
  wire step_go;
  wire step_read;

  assign denied = c1_valid & c1_read & ~c1_granted;
  assign issue = denied ? c1_step : step;
  assign copying = (state == ST_COPY) | denied;
  assign in_flight = {2'b00, c1_valid & ~denied} + {2'b00, c2_valid} + out_count;
  assign room = (in_flight < OUT_DEPTH) & ~out_full;
  assign step_is_trailer = ~parity & (issue == LAST_STEP);
  assign step_wants_read = ~broken & ~dead & ~step_is_trailer & (issue < need) &
      ~(ended & (issue >= count));
  assign step_can_read = (issue < count) | ended;
  assign step_go = copying & room & (~step_wants_read | step_can_read);
  assign step_read = step_go & step_wants_read;
  assign ring_rd_t = {LINES{issue}};

  always @* begin
    ring_rd_valid = {LINES{1'b0}};
    ring_rd_valid[line] = step_read;
    ring_busy = {LINES{1'b0}};
    ring_busy[line] = (state != ST_IDLE);
  end

  // STAGE 2: ALIGN
  wire [HFH_DATA_W-1:0] c2_column;
  wire [HFH_KEEP_W-1:0] column_keep;
  wire unused_keep = ^column_keep;
  wire [HFH_DATA_W-1:0] c2_beat;
  wire [HFH_DATA_W-1:0] trailer_beat;
  wire [15:0] trailer_length;
  wire [31:0] trailer_crc;

  hfh_syn_align u_align (
      .prev_beat  (prev_raw),
      .cur_beat   (c2_raw),
      .poff       (poff),
      .plen       (plen),
      .word       (c2_word),
      .column_beat(c2_column),
      .keep       (column_keep)
  );

  assign {trailer_length, trailer_crc} = trailer;
  assign trailer_beat = {
    16'h0000,
    trailer_crc[7:0],
    trailer_crc[15:8],
    trailer_crc[23:16],
    trailer_crc[31:24],
    trailer_length[7:0],
    trailer_length[15:8]
  };
  assign c2_beat = c2_trailer ? trailer_beat : c2_column;
  assign out_push = c2_valid & c2_emit;
  assign out_word = {row, c2_last, c2_beat};

  // Column beats past the payload come out zero from the length cut of the aligner.
  wire [WORD_W-1:0] step_word;
  assign step_word = step_is_trailer ? TRAILER_BEAT : issue - 8'd1;

  // REQUEST PICK
  reg pick_valid;
  reg [LINE_W-1:0] pick;
  reg [LINE_W-1:0] cand;

  always @* begin : request_pick
    integer l;
    pick_valid = 1'b0;
    pick = rr_next;
    for (l = LINES - 1; l >= 0; l = l - 1) begin
      cand = (rr_next + l[LINE_W-1:0] >= LINES) ? rr_next + l[LINE_W-1:0] - LINES[LINE_W-1:0] :
          rr_next + l[LINE_W-1:0];
      if (copy_valid[cand]) begin
        pick_valid = 1'b1;
        pick = cand;
      end
    end
    copy_ready = {LINES{1'b0}};
    copy_ready[pick] = (state == ST_IDLE) & pick_valid;
  end

  wire [ENTRY_W-1:0] pick_entry;
  wire [ROW_W-1:0] pick_row;
  wire pick_norow;
  assign {pick_entry, pick_row, pick_norow} = copy_data[pick*COPY_W+:COPY_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      line <= {LINE_W{1'b0}};
      entry <= {ENTRY_W{1'b0}};
      row <= {ROW_W{1'b0}};
      step <= {BEATS_W{1'b0}};
      broken <= 1'b0;
      rr_next <= {LINE_W{1'b0}};
      release_valid <= {LINES{1'b0}};
      row_done_valid <= 1'b0;
      row_done_row <= {ROW_W{1'b0}};
      row_done_stored <= 1'b0;
      row_done_usable <= 1'b0;
      c1_valid <= 1'b0;
      c1_read <= 1'b0;
      c1_granted <= 1'b0;
      c1_step <= {BEATS_W{1'b0}};
      c1_word <= {WORD_W{1'b0}};
      c1_emit <= 1'b0;
      c1_trailer <= 1'b0;
      c1_last <= 1'b0;
      c2_valid <= 1'b0;
      c2_raw <= {HFH_DATA_W{1'b0}};
      c2_word <= {WORD_W{1'b0}};
      c2_emit <= 1'b0;
      c2_trailer <= 1'b0;
      c2_last <= 1'b0;
      prev_raw <= {HFH_DATA_W{1'b0}};
    end else if (clear) begin
      state <= ST_IDLE;
      step <= {BEATS_W{1'b0}};
      broken <= 1'b0;
      rr_next <= {LINE_W{1'b0}};
      release_valid <= {LINES{1'b0}};
      row_done_valid <= 1'b0;
      c1_valid <= 1'b0;
      c2_valid <= 1'b0;
    end else begin
      release_valid <= {LINES{1'b0}};
      row_done_valid <= 1'b0;

      // Pipeline
      c1_valid <= step_go;
      c1_read <= step_read;
      c1_granted <= ring_rd_grant[line];
      c1_step <= issue;
      c1_word <= step_word;
      c1_emit <= (issue != {BEATS_W{1'b0}});
      c1_trailer <= step_is_trailer;
      c1_last <= (issue == LAST_STEP);
      c2_valid <= c1_valid & ~denied;
      c2_raw <= c1_read ? ring_data[line*HFH_DATA_W+:HFH_DATA_W] : {HFH_DATA_W{1'b0}};
      c2_word <= c1_word;
      c2_emit <= c1_emit;
      c2_trailer <= c1_trailer;
      c2_last <= c1_last;
      if (c2_valid) begin
        prev_raw <= c2_raw;
      end

      case (state)
        ST_IDLE: begin
          step   <= {BEATS_W{1'b0}};
          broken <= 1'b0;
          if (pick_valid) begin
            rr_next <= (pick == LINES - 1) ? {LINE_W{1'b0}} : pick + 2'd1;
            line <= pick;
            entry <= pick_entry;
            row <= pick_row;
            if (pick_norow) begin
              release_valid[pick] <= 1'b1;
            end else begin
              state <= ST_COPY;
            end
          end
        end
        ST_COPY: begin
          if (dead) begin
            broken <= 1'b1;
          end
          if (step_go) begin
            if (issue == LAST_STEP) begin
              state <= ST_DRAIN;
            end else begin
              step <= issue + 8'd1;
            end
          end else if (denied) begin
            step <= c1_step;
          end
        end
        ST_DRAIN: begin
          if (denied) begin
            if (dead) begin
              broken <= 1'b1;
            end
            state <= step_go ? ST_DRAIN : ST_COPY;
            step  <= c1_step;
          end else if (!c1_valid && !c2_valid) begin
            release_valid[line] <= 1'b1;
            state <= ST_DONE;
          end
        end
        default: begin
          if (sus_done_valid && (sus_done_row == row)) begin
            row_done_valid <= 1'b1;
            row_done_row <= row;
            row_done_stored <= sus_done_ok;
            row_done_usable <= sus_done_ok & ~broken;
            state <= ST_IDLE;
          end
        end
      endcase
    end
  end

endmodule
