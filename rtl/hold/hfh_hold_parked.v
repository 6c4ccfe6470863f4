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
  reg [P:0] below;  // runs that start at or below the packet, a prefix of the table
  reg [P-1:0] below_prev;  // the entry below is at or below the packet
  reg [P-1:0] at_pos;  // one-hot: where the packet would be inserted
  reg [P-1:0] at_prev;  // one-hot: the last run at or below the packet
  reg [P-1:0] at_next;  // one-hot: the first run above the packet
  reg [P-1:0] at_last;
  reg has_prev;
  reg has_next;
  reg copy;
  reg span;
  reg join_prev;
  reg join_next;
  reg full;
  reg [H_W-1:0] prev_tail;
  reg [H_W-1:0] next_head;
  reg [RUN_W-1:0] fresh;
  reg insert;
  reg cut;
  reg [P-1:0] insert_here;
  reg [P-1:0] insert_shift;
  reg [P-1:0] cut_shift;
  reg [P*RUN_W-1:0] edited;

  always @* begin : b_parked
    integer i;

    // PLACE AMONG THE RUNS
    // The runs are sorted and disjoint, so the runs at or below the packet are a prefix. Its
    // edges give the neighbours one-hot, so no count of the prefix is needed.
    for (i = 0; i < P; i = i + 1) begin
      used[i] = i < count;
    end
    below = {1'b0, used & s_ge_first};
    below_prev = {below[P-2:0], 1'b1};
    at_pos = ~below[P-1:0] & below_prev;
    at_prev = below[P-1:0] & ~below[P:1];
    at_next = used & at_pos;
    has_prev = below[0];
    has_next = |at_next;
    full = count == P_FULL;
    copy = |(at_prev & end_ge_e);
    join_prev = |(at_prev & end_ge_s);
    join_next = |(at_next & e_ge_first);
    span = join_next && !(|(at_next & end_ge_e));
    prev_tail = {H_W{1'b0}};
    next_head = {H_W{1'b0}};
    for (i = 0; i < P; i = i + 1) begin
      prev_tail = prev_tail | (row[i*RUN_W+F_TAIL+:H_W] & {H_W{at_prev[i]}});
      next_head = next_head | (row[i*RUN_W+F_HEAD+:H_W] & {H_W{at_next[i]}});
    end

    drop = place && (copy || span || (!join_prev && !join_next && full));
    lost = place && !copy && (span || (!join_prev && !join_next && full));
    new_hole = place && !drop && !join_prev && !join_next;

    // ROW UPDATE
    // A new run or the evicted segment is inserted, a joined or placed run is cut out, and
    // the run below or above the packet takes its bounds. When the packet joins two runs,
    // the run above is the entry after the run below, which takes that entry's end and tail.
    fresh = {pkt_first, pkt_end, pkt_handle, pkt_tail};
    insert = 1'b0;
    cut = 1'b0;
    insert_here = at_pos;
    insert_shift = ~below_prev;
    cut_shift = ~below[P-1:0];
    edited = row;
    if (evict) begin
      insert = 1'b1;
      insert_here = {{(P - 1) {1'b0}}, 1'b1};
      insert_shift = {{(P - 1) {1'b1}}, 1'b0};
      fresh = {evict_first, evict_last, evict_head, evict_tail};
    end else if (remove) begin
      cut = 1'b1;
      cut_shift = {P{1'b1}};
    end else if (place && !drop) begin
      insert = !join_prev && !join_next;
      cut = join_prev && join_next;
      for (i = 0; i < P - 1; i = i + 1) begin
        if (join_prev && join_next && at_prev[i]) begin
          edited[i*RUN_W+F_END+:HFH_SEQ_W] = row[(i+1)*RUN_W+F_END+:HFH_SEQ_W];
          edited[i*RUN_W+F_TAIL+:H_W] = row[(i+1)*RUN_W+F_TAIL+:H_W];
        end
      end
      for (i = 0; i < P; i = i + 1) begin
        if (join_prev && !join_next && at_prev[i]) begin
          edited[i*RUN_W+F_END+:HFH_SEQ_W] = pkt_end;
          edited[i*RUN_W+F_TAIL+:H_W] = pkt_tail;
        end else if (join_next && !join_prev && at_next[i]) begin
          edited[i*RUN_W+F_FIRST+:HFH_SEQ_W] = pkt_first;
          edited[i*RUN_W+F_HEAD+:H_W] = pkt_handle;
        end
      end
    end
    new_row = edited;
    for (i = 0; i < P; i = i + 1) begin
      if (insert && insert_here[i]) begin
        new_row[i*RUN_W+:RUN_W] = fresh;
      end else if (insert && insert_shift[i] && i > 0) begin
        new_row[i*RUN_W+:RUN_W] = edited[(i-1)*RUN_W+:RUN_W];
      end else if (cut && cut_shift[i] && i < P - 1) begin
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
  end

  // ENDS OF THE CHAIN
  // These feed the segment update, which drives the eviction back into this table, so they
  // are worked out apart from the placement.
  always @* begin : b_chain
    integer i;

    for (i = 0; i < P; i = i + 1) begin
      at_last[i] = i < count && i + 1 >= count;
    end
    chain_head = row[F_HEAD+:H_W];
    chain_tail = {H_W{1'b0}};
    for (i = 0; i < P; i = i + 1) begin
      chain_tail = chain_tail | (row[i*RUN_W+F_TAIL+:H_W] & {H_W{at_last[i]}});
    end
  end

endmodule
