// Hold segment update: the placement, merge, reset and ranges of one channel in stage 3.

module hfh_hold_update (
    op,
    pkt_handle,
    pkt_tail,
    pkt_first,
    pkt_end,
    expect_seq,
    failed,
    shadow,
    parked,
    full,
    reach_first,
    replace,
    park_head,
    park_tail,
    drain_now,
    s_ge_first,
    end_ge_s,
    e_ge_first,
    end_ge_e,
    exp_ge_first_in,
    exp_ge_end_in,
    exp_ge_s,
    exp_ge_e,
    in_valid,
    in_first,
    in_last,
    in_head,
    in_tail,
    in_rank,
    in_opened,
    in_asked,
    v,
    first,
    last,
    head,
    tail,
    rank,
    opened,
    asked,
    ev_close,
    ev_open,
    ev_update,
    ev_lower,
    drop,
    forced,
    park,
    keep,
    lost,
    to_park,
    force_ok,
    link,
    link_addr,
    link_data,
    more,
    more_addr,
    more_data,
    walk,
    walk_snapshot,
    walk_head,
    walk_tail,
    evict,
    evict_head,
    evict_tail,
    evict_first,
    evict_last,
    offer,
    rel,
    front_handle,
    front_first,
    front_valid
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hfh_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam H_W = HFH_HANDLE_W;
  localparam K = HFH_SEGMENTS;
  localparam K_W = HFH_SEG_W;
  localparam OP_W = 2;
  localparam [OP_W-1:0] OP_PLACE = 2'd1;
  localparam [OP_W-1:0] OP_CLEAR = 2'd2;

  // OPERATION
  input wire [OP_W-1:0] op;
  input wire [H_W-1:0] pkt_handle;
  input wire [H_W-1:0] pkt_tail;  // last packet of a parked run, else the packet itself
  input wire [HFH_SEQ_W-1:0] pkt_first;  // first undelivered sequence
  input wire [HFH_SEQ_W-1:0] pkt_end;
  input wire [HFH_SEQ_W-1:0] expect_seq;
  input wire failed;  // the store could not keep it
  input wire shadow;  // a shadow or former shadow
  input wire parked;  // the channel has a parked run
  input wire full;  // every parked run of the channel is taken
  input wire reach_first;  // the packet reaches the first parked run
  input wire replace;  // this placement is the first parked run's
  input wire [H_W-1:0] park_head;  // head of the first parked run
  input wire [H_W-1:0] park_tail;  // tail of the last parked run
  input wire drain_now;  // release every range, the session has switched

  // COMPARES OF STAGE 2
  input wire [K-1:0] s_ge_first;  // s at or after the segment's first
  input wire [K-1:0] end_ge_s;  // s at or before the segment's end
  input wire [K-1:0] e_ge_first;
  input wire [K-1:0] end_ge_e;
  input wire [K-1:0] exp_ge_first_in;  // no range before the segment
  input wire [K-1:0] exp_ge_end_in;
  input wire exp_ge_s;
  input wire exp_ge_e;

  // SEGMENTS OF THE CHANNEL
  input wire [K-1:0] in_valid;
  input wire [K*HFH_SEQ_W-1:0] in_first;
  input wire [K*HFH_SEQ_W-1:0] in_last;
  input wire [K*H_W-1:0] in_head;
  input wire [K*H_W-1:0] in_tail;
  input wire [K*K_W-1:0] in_rank;
  input wire [K-1:0] in_opened;
  input wire [K-1:0] in_asked;

  // UPDATED SEGMENTS, LINKS AND RANGE EVENTS
  output reg [K-1:0] v;
  output reg [K*HFH_SEQ_W-1:0] first;
  output reg [K*HFH_SEQ_W-1:0] last;
  output reg [K*H_W-1:0] head;
  output reg [K*H_W-1:0] tail;
  output reg [K*K_W-1:0] rank;
  output reg [K-1:0] opened;
  output reg [K-1:0] asked;
  output reg drop;
  output reg forced;
  output reg park;  // the evicted segment leaves a new parked hole
  output reg keep;  // the first parked run still finds no room
  output reg lost;  // the highest segment dropped for a shadow, counts HOLD_DROP
  output reg to_park;  // the packet goes to the parked runs
  output reg force_ok;  // no segment lies at or behind E
  output reg link;
  output reg [H_W-1:0] link_addr;
  output reg [H_W-1:0] link_data;
  output reg [K-2:0] more;  // link writes after the first, in order
  output reg [(K-1)*H_W-1:0] more_addr;
  output reg [(K-1)*H_W-1:0] more_data;
  output reg walk;
  output reg [K-1:0] walk_snapshot;
  output reg [K*H_W-1:0] walk_head;
  output reg [K*H_W-1:0] walk_tail;
  output reg evict;  // the highest segment becomes the parked run
  output reg [H_W-1:0] evict_head;
  output reg [H_W-1:0] evict_tail;
  output reg [HFH_SEQ_W-1:0] evict_first;
  output reg [HFH_SEQ_W-1:0] evict_last;
  output reg [K-1:0] ev_close;
  output reg [K-1:0] ev_open;
  output reg [K-1:0] ev_update;
  output reg [K*HFH_SEQ_W-1:0] ev_lower;
  output reg offer;
  output reg rel;
  output reg [H_W-1:0] front_handle;
  output reg [HFH_SEQ_W-1:0] front_first;
  output reg front_valid;

  reg [K-1:0] lo;
  reg [K-1:0] hi;
  reg [K-1:0] dup;
  reg [K-1:0] exp_ge_first;  // after the update
  reg [K-1:0] exp_ge_end;
  reg [K_W:0] hi_count;
  reg [K_W:0] below;
  reg [K_W-1:0] lo_slot;
  reg [K_W-1:0] new_slot;
  reg [K_W-1:0] used_slot;  // lowest valid segment
  reg [K_W-1:0] top_slot;  // highest segment
  reg evict_drop;  // the highest segment is dropped to make room
  reg need;  // no free segment and none touched
  reg renew;  // the evicted slot's range is closed and opened again
  reg new_free;
  reg [K*H_W-1:0] chain_addr;
  reg [K*H_W-1:0] chain_data;
  reg [K-1:0] chain_valid;
  reg [K_W-1:0] hi_min;
  reg [K*K_W-1:0] hi_at;  // higher segments in rank order
  reg [K_W-1:0] hi_last;
  reg [K_W-1:0] target;
  reg [K_W-1:0] removed;  // at most three segments go
  reg [K_W-1:0] prev;
  reg has_prev;
  reg lower_is_exp;

  always @* begin : b_update
    integer k;
    integer j;
    integer n;

    v = in_valid;
    first = in_first;
    last = in_last;
    head = in_head;
    tail = in_tail;
    rank = in_rank;
    opened = in_opened;
    asked = in_asked;
    exp_ge_first = exp_ge_first_in;
    exp_ge_end = exp_ge_end_in;
    lo = v & s_ge_first & end_ge_s;
    hi = v & ~s_ge_first & e_ge_first;
    dup = lo & end_ge_e;
    hi_count = {(K_W + 1) {1'b0}};
    below = {(K_W + 1) {1'b0}};
    lo_slot = {K_W{1'b0}};
    new_slot = {K_W{1'b0}};
    used_slot = {K_W{1'b0}};
    top_slot = {K_W{1'b0}};
    new_free = 1'b0;
    hi_min = {K_W{1'b1}};
    for (k = K - 1; k >= 0; k = k - 1) begin
      if (lo[k]) begin
        lo_slot = k[K_W-1:0];
      end
      if (hi[k] && rank[k*K_W+:K_W] < hi_min) begin
        hi_min = rank[k*K_W+:K_W];
      end
      if (v[k] && rank[k*K_W+:K_W] == {K_W{1'b1}}) begin
        top_slot = k[K_W-1:0];
      end
      if (!v[k]) begin
        new_slot = k[K_W-1:0];
        new_free = 1'b1;
      end else begin
        used_slot = k[K_W-1:0];
      end
    end
    for (k = 0; k < K; k = k + 1) begin
      hi_count = hi_count + {{K_W{1'b0}}, hi[k]};
      below = below + {{K_W{1'b0}}, v[k] && s_ge_first[k]};
    end

    // The higher segments are consecutive in rank, so the i-th has rank hi_min + i.
    hi_at = {(K * K_W) {1'b0}};
    for (j = 0; j < K; j = j + 1) begin
      for (k = 0; k < K; k = k + 1) begin
        if (hi[k] && {1'b0, rank[k*K_W+:K_W]} == {1'b0, hi_min} + j[K_W:0]) begin
          hi_at[j*K_W+:K_W] = k[K_W-1:0];
        end
      end
    end
    hi_last = hi_at[(hi_count[K_W-1:0]-1'b1)*K_W+:K_W];
    target = (|lo) ? lo_slot : hi_at[0+:K_W];
    removed = hi_count[K_W-1:0] - {{(K_W - 1) {1'b0}}, !(|lo)};

    // Links of a merge: the lower segment's tail to the packet, the packet to the first
    // higher head, and each higher tail to the next higher head.
    chain_valid = {K{1'b0}};
    chain_addr = {(K * H_W) {1'b0}};
    chain_data = {(K * H_W) {1'b0}};
    n = 0;
    if (|lo) begin
      chain_valid[0] = 1'b1;
      chain_addr[0+:H_W] = tail[lo_slot*H_W+:H_W];
      chain_data[0+:H_W] = pkt_handle;
      n = 1;
    end
    chain_valid[n] = 1'b1;
    chain_addr[n*H_W+:H_W] = pkt_tail;
    chain_data[n*H_W+:H_W] = head[hi_at[0+:K_W]*H_W+:H_W];
    for (j = 1; j < K; j = j + 1) begin
      if (j < hi_count && n + j < K) begin
        chain_valid[n+j] = 1'b1;
        chain_addr[(n+j)*H_W+:H_W] = tail[hi_at[(j-1)*K_W+:K_W]*H_W+:H_W];
        chain_data[(n+j)*H_W+:H_W] = head[hi_at[j*K_W+:K_W]*H_W+:H_W];
      end
    end

    drop = 1'b0;
    forced = 1'b0;
    park = 1'b0;
    keep = 1'b0;
    lost = 1'b0;
    to_park = 1'b0;
    renew = 1'b0;
    need = !(|lo) && !(|hi) && !new_free;
    force_ok = !(|(in_valid & exp_ge_first_in));
    link = 1'b0;
    link_addr = {H_W{1'b0}};
    link_data = {H_W{1'b0}};
    more = {(K - 1) {1'b0}};
    more_addr = {((K - 1) * H_W) {1'b0}};
    more_data = {((K - 1) * H_W) {1'b0}};
    walk = 1'b0;
    evict = 1'b0;
    evict_drop = 1'b0;
    evict_head = in_head[top_slot*H_W+:H_W];
    evict_tail = in_tail[top_slot*H_W+:H_W];
    evict_first = in_first[top_slot*HFH_SEQ_W+:HFH_SEQ_W];
    evict_last = in_last[top_slot*HFH_SEQ_W+:HFH_SEQ_W];

    // PLACEMENT
    if (op == OP_PLACE) begin
      if (failed) begin
        // A store failure drops the packet and asks the gap unit to release the head range.
        drop   = 1'b1;
        forced = 1'b1;
      end else if (need && !replace && (exp_ge_s || !s_ge_first[top_slot]) &&
                   (!full || (shadow && exp_ge_s))) begin
        // A packet below the highest segment, or at or behind E, takes that segment's slot,
        // and the segment becomes the first parked run. With the runs full, only a shadow,
        // which must be kept, takes the slot, and the highest segment is dropped instead.
        evict = !full;
        evict_drop = full;
        lost = full;
        renew = !exp_ge_s;
        park = !full && !exp_ge_s && force_ok;
        forced = !full && !exp_ge_s && force_ok;
        for (k = 0; k < K; k = k + 1) begin
          if (v[k] && k[K_W-1:0] != top_slot && rank[k*K_W+:K_W] >= below[K_W-1:0]) begin
            rank[k*K_W+:K_W] = rank[k*K_W+:K_W] + 1'b1;
          end
        end
        first[top_slot*HFH_SEQ_W+:HFH_SEQ_W] = pkt_first;
        last[top_slot*HFH_SEQ_W+:HFH_SEQ_W] = pkt_end;
        head[top_slot*H_W+:H_W] = pkt_handle;
        tail[top_slot*H_W+:H_W] = pkt_tail;
        rank[top_slot*K_W+:K_W] = below[K_W-1:0];
        asked[top_slot] = 1'b0;
        exp_ge_first[top_slot] = exp_ge_s;
        exp_ge_end[top_slot] = exp_ge_e;
      end else if (!replace && !(|lo) && !(|hi) && (need || (parked && reach_first))) begin
        // A packet beyond the highest segment is parked, and so is one that would start a
        // segment at or above the first run before that run is placed again.
        to_park = 1'b1;
      end else if (need) begin
        keep = 1'b1;
      end else if ((|dup) && replace) begin
        // A parked run that held data now covers is put behind its segment's tail. Its
        // packets are offered behind E there and discarded one by one.
        link = 1'b1;
        link_addr = tail[lo_slot*H_W+:H_W];
        link_data = pkt_handle;
        tail[lo_slot*H_W+:H_W] = pkt_tail;
      end else if (|dup) begin
        drop = 1'b1;
      end else if (|hi) begin
        // The packet reaches one or more higher segments, so they merge into the lower
        // segment, or into the first of them. Packets of a spanned segment stay linked and
        // are discarded when offered behind E.
        link = chain_valid[0];
        link_addr = chain_addr[0+:H_W];
        link_data = chain_data[0+:H_W];
        more = chain_valid[K-1:1];
        more_addr = chain_addr[K*H_W-1:H_W];
        more_data = chain_data[K*H_W-1:H_W];
        if (!(|lo)) begin
          head[target*H_W+:H_W] = pkt_handle;
          first[target*HFH_SEQ_W+:HFH_SEQ_W] = pkt_first;
          exp_ge_first[target] = exp_ge_s;
        end
        tail[target*H_W+:H_W] = tail[hi_last*H_W+:H_W];
        last[target*HFH_SEQ_W+:HFH_SEQ_W] = end_ge_e[hi_last] ?
            last[hi_last*HFH_SEQ_W+:HFH_SEQ_W] : pkt_end;
        exp_ge_end[target] = end_ge_e[hi_last] ? exp_ge_end_in[hi_last] : exp_ge_e;
        for (k = 0; k < K; k = k + 1) begin
          if (hi[k] && k[K_W-1:0] != target) begin
            v[k] = 1'b0;
          end
        end
        for (k = 0; k < K; k = k + 1) begin
          if (v[k] && rank[k*K_W+:K_W] > rank[hi_last*K_W+:K_W]) begin
            rank[k*K_W+:K_W] = rank[k*K_W+:K_W] - removed;
          end
        end
      end else if (|lo) begin
        link = 1'b1;
        link_addr = tail[lo_slot*H_W+:H_W];
        link_data = pkt_handle;
        tail[lo_slot*H_W+:H_W] = pkt_tail;
        last[lo_slot*HFH_SEQ_W+:HFH_SEQ_W] = pkt_end;
        exp_ge_end[lo_slot] = exp_ge_e;
      end else begin
        for (k = 0; k < K; k = k + 1) begin
          if (v[k] && rank[k*K_W+:K_W] >= below[K_W-1:0]) begin
            rank[k*K_W+:K_W] = rank[k*K_W+:K_W] + 1'b1;
          end
        end
        v[new_slot] = 1'b1;
        first[new_slot*HFH_SEQ_W+:HFH_SEQ_W] = pkt_first;
        last[new_slot*HFH_SEQ_W+:HFH_SEQ_W] = pkt_end;
        head[new_slot*H_W+:H_W] = pkt_handle;
        tail[new_slot*H_W+:H_W] = pkt_tail;
        rank[new_slot*K_W+:K_W] = below[K_W-1:0];
        opened[new_slot] = 1'b0;
        asked[new_slot] = 1'b0;
        exp_ge_first[new_slot] = exp_ge_s;
        exp_ge_end[new_slot] = exp_ge_e;
      end
    end

    // CHANNEL RESET
    // A parked run is walked too, behind the tail of the lowest valid segment or alone in
    // slot 0.
    walk_snapshot = v;
    walk_head = head;
    walk_tail = tail;
    if (evict_drop) begin
      walk = 1'b1;
      walk_snapshot = {{(K - 1) {1'b0}}, 1'b1};
      walk_head[0+:H_W] = evict_head;
      walk_tail[0+:H_W] = evict_tail;
    end
    if (op == OP_CLEAR) begin
      walk = (|v) || parked;
      if (parked && !(|v)) begin
        walk_snapshot[0] = 1'b1;
        head[0+:H_W] = park_head;
        tail[0+:H_W] = park_tail;
      end else if (parked) begin
        link = 1'b1;
        link_addr = tail[used_slot*H_W+:H_W];
        link_data = park_head;
        tail[used_slot*H_W+:H_W] = park_tail;
      end
      walk_head = head;
      walk_tail = tail;
      v = {K{1'b0}};
    end

    // RANGES AFTER THE UPDATE
    // The range before a segment runs from E, or from the end of the segment below when
    // that end is beyond E, to the segment's first sequence.
    ev_close = {K{1'b0}};
    ev_open = {K{1'b0}};
    ev_update = {K{1'b0}};
    ev_lower = {(K * HFH_SEQ_W) {1'b0}};
    offer = 1'b0;
    rel = 1'b0;
    front_valid = 1'b0;
    front_handle = {H_W{1'b0}};
    front_first = {HFH_SEQ_W{1'b0}};
    for (k = 0; k < K; k = k + 1) begin
      has_prev = 1'b0;
      prev = {K_W{1'b0}};
      for (j = 0; j < K; j = j + 1) begin
        // Widened so the top rank does not wrap onto the head.
        if (v[j] && v[k] && {1'b0, rank[j*K_W+:K_W]} + 1'b1 == {1'b0, rank[k*K_W+:K_W]}) begin
          has_prev = 1'b1;
          prev = j[K_W-1:0];
        end
      end
      lower_is_exp = !has_prev || exp_ge_end[prev];
      ev_lower[k*HFH_SEQ_W+:HFH_SEQ_W] = lower_is_exp ? expect_seq :
          last[prev*HFH_SEQ_W+:HFH_SEQ_W];
      if (renew && k[K_W-1:0] == top_slot) begin
        ev_close[k] = opened[k];
        ev_open[k]  = v[k] && !exp_ge_first[k];
      end else if (opened[k] && !(v[k] && !exp_ge_first[k])) begin
        ev_close[k] = 1'b1;
      end else if (!opened[k] && v[k] && !exp_ge_first[k]) begin
        ev_open[k] = 1'b1;
      end else if (opened[k] && ((op == OP_PLACE && !keep && !to_park) || lower_is_exp)) begin
        // A run that found no room and a packet gone to the runs change no segment, so
        // they send no updates that would hold a close back behind them.
        ev_update[k] = 1'b1;
      end
      if (v[k] && rank[k*K_W+:K_W] == {K_W{1'b0}}) begin
        front_valid = 1'b1;
        front_handle = head[k*H_W+:H_W];
        front_first = first[k*HFH_SEQ_W+:HFH_SEQ_W];
        offer = exp_ge_first[k];
        rel = !exp_ge_first[k] && ((|asked) || drain_now);
      end
    end
  end

endmodule
