// Hold parked runs: the sorted run table of one channel in stage 3 of the channel pipeline.

module hfh_hold_parked (
    place,
    evict,
    remove,
    pkt_handle,
    pkt_tail,
    pkt_first,
    pkt_end,
    evict_head,
    evict_tail,
    evict_first,
    evict_last,
    count,
    row,
    s_ge_first,
    end_ge_s,
    e_ge_first,
    end_ge_e,
    new_row,
    new_count,
    write,
    drop,
    lost,
    new_hole,
    link,
    link_addr,
    link_data,
    link_next,
    link_next_addr,
    link_next_data,
    chain_head,
    chain_tail
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hfh_defs.vh"
  `include "hfh_hold_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam H_W = HFH_HANDLE_W;
  localparam P = HFH_PARK_RUNS;
  localparam P_W = HFH_PARK_W;
  localparam RUN_W = 2 * HFH_SEQ_W + 2 * H_W;
  localparam [P_W-1:0] P_FULL = P;
  localparam I_W = P_W - 1;  // index of a run

  // Fields of a run
  localparam F_TAIL = 0;
  localparam F_HEAD = H_W;
  localparam F_END = 2 * H_W;
  localparam F_FIRST = 2 * H_W + HFH_SEQ_W;

  // OPERATION
  input wire place;  // the packet goes to the table
  input wire evict;  // the highest segment becomes the first run
  input wire remove;  // the first run found room in the segments
  input wire [H_W-1:0] pkt_handle;
  input wire [H_W-1:0] pkt_tail;
  input wire [HFH_SEQ_W-1:0] pkt_first;
  input wire [HFH_SEQ_W-1:0] pkt_end;
  input wire [H_W-1:0] evict_head;
  input wire [H_W-1:0] evict_tail;
  input wire [HFH_SEQ_W-1:0] evict_first;
  input wire [HFH_SEQ_W-1:0] evict_last;

  // TABLE OF THE CHANNEL AND COMPARES OF STAGE 2
  input wire [P_W-1:0] count;
  input wire [P*RUN_W-1:0] row;
  input wire [P-1:0] s_ge_first;  // s at or after the run's first
  input wire [P-1:0] end_ge_s;  // s at or before the run's end
  input wire [P-1:0] e_ge_first;  // e at or after the run's first
  input wire [P-1:0] end_ge_e;  // e at or before the run's end

  // UPDATED TABLE
  output reg [P*RUN_W-1:0] new_row;
  output reg [P_W-1:0] new_count;
  output reg write;
  output reg drop;
  output reg lost;  // no room, counts HOLD_DROP
  output reg new_hole;  // a new run in a hole of its own
  output reg link;
  output reg [H_W-1:0] link_addr;
  output reg [H_W-1:0] link_data;
  output reg link_next;
  output reg [H_W-1:0] link_next_addr;
  output reg [H_W-1:0] link_next_data;
  output reg [H_W-1:0] chain_head;
  output reg [H_W-1:0] chain_tail;

  reg [P-1:0] used;
  reg [P_W-1:0] pos;  // runs that start at or below the packet
  reg [I_W-1:0] prev;
  reg [I_W-1:0] next;
  reg has_prev;
  reg has_next;
  reg copy;
  reg span;
  reg join_prev;
  reg join_next;
  reg full;
  reg [H_W-1:0] prev_tail;
  reg [H_W-1:0] next_head;
  reg [H_W-1:0] next_tail;
  reg [HFH_SEQ_W-1:0] next_end;
  reg [I_W-1:0] last;
  reg [RUN_W-1:0] fresh;
  reg insert;
  reg [I_W-1:0] insert_at;
  reg cut;
  reg [I_W-1:0] cut_at;
  reg [P*RUN_W-1:0] edited;

  always @* begin : b_parked
    integer i;

    // PLACE AMONG THE RUNS
    // The runs are sorted and disjoint, so the runs at or below the packet are a prefix.
    for (i = 0; i < P; i = i + 1) begin
      used[i] = i < count;
    end
    pos = {P_W{1'b0}};
    for (i = 0; i < P; i = i + 1) begin
      pos = pos + {{(P_W - 1) {1'b0}}, used[i] && s_ge_first[i]};
    end
    has_prev = pos != {P_W{1'b0}};
    has_next = pos < count;
    prev = pos[I_W-1:0] - 1'b1;
    next = pos[I_W-1:0];
    last = count[I_W-1:0] - 1'b1;
    prev_tail = row[prev*RUN_W+F_TAIL+:H_W];
    next_head = row[next*RUN_W+F_HEAD+:H_W];
    next_tail = row[next*RUN_W+F_TAIL+:H_W];
    next_end = row[next*RUN_W+F_END+:HFH_SEQ_W];
    full = count == P_FULL;
    copy = has_prev && end_ge_e[prev];
    join_prev = has_prev && end_ge_s[prev];
    join_next = has_next && e_ge_first[next];
    span = join_next && !end_ge_e[next];

    drop = place && (copy || span || (!join_prev && !join_next && full));
    lost = place && !copy && (span || (!join_prev && !join_next && full));
    new_hole = place && !drop && !join_prev && !join_next;

    // ROW UPDATE
    // A new run or the evicted segment is inserted, a joined or placed run is cut out, and
    // the run below or above the packet takes its bounds.
    fresh = {pkt_first, pkt_end, pkt_handle, pkt_tail};
    insert = 1'b0;
    insert_at = next;
    cut = 1'b0;
    cut_at = {I_W{1'b0}};
    edited = row;
    if (evict) begin
      insert = 1'b1;
      insert_at = {I_W{1'b0}};
      fresh = {evict_first, evict_last, evict_head, evict_tail};
    end else if (remove) begin
      cut = 1'b1;
    end else if (place && !drop) begin
      if (join_prev && join_next) begin
        edited[prev*RUN_W+F_END+:HFH_SEQ_W] = next_end;
        edited[prev*RUN_W+F_TAIL+:H_W] = next_tail;
        cut = 1'b1;
        cut_at = next;
      end else if (join_prev) begin
        edited[prev*RUN_W+F_END+:HFH_SEQ_W] = pkt_end;
        edited[prev*RUN_W+F_TAIL+:H_W] = pkt_tail;
      end else if (join_next) begin
        edited[next*RUN_W+F_FIRST+:HFH_SEQ_W] = pkt_first;
        edited[next*RUN_W+F_HEAD+:H_W] = pkt_handle;
      end else begin
        insert = 1'b1;
      end
    end
    new_row = edited;
    for (i = 0; i < P; i = i + 1) begin
      if (insert && i[I_W-1:0] == insert_at) begin
        new_row[i*RUN_W+:RUN_W] = fresh;
      end else if (insert && i[I_W-1:0] > insert_at) begin
        new_row[i*RUN_W+:RUN_W] = edited[(i-1)*RUN_W+:RUN_W];
      end else if (cut && i[I_W-1:0] >= cut_at && i < P - 1) begin
        new_row[i*RUN_W+:RUN_W] = edited[(i+1)*RUN_W+:RUN_W];
      end
    end
    new_count = count + {{(P_W - 1) {1'b0}}, insert} - {{(P_W - 1) {1'b0}}, cut};
    write = insert || cut || (place && !drop);

    // LINKS
    // Every parked packet stays on one chain from the first run's head to the last run's
    // tail, so a channel reset can walk them all.
    link = 1'b0;
    link_addr = prev_tail;
    link_data = pkt_handle;
    link_next = 1'b0;
    link_next_addr = pkt_tail;
    link_next_data = next_head;
    if (evict) begin
      link = count != {P_W{1'b0}};
      link_addr = evict_tail;
      link_data = row[F_HEAD+:H_W];
    end else if (place && !drop) begin
      link = has_prev;
      link_next = has_next;
    end

    chain_head = row[F_HEAD+:H_W];
    chain_tail = row[last*RUN_W+F_TAIL+:H_W];
  end

endmodule
