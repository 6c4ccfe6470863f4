module tb_gap;

  /* verilator lint_off UNUSEDPARAM */
  `include "hfh_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int SLOTS = 256;
  localparam longint NEVER = 64'h7FFF_FFFF_FFFF_FFFF;
  localparam int SCAN_LATE = 260;  // lateness allowed to every timer
  localparam int REQ_RISE = 3;  // scan decision to gap_req_valid
  localparam int REL_RISE = 2;  // scan or force decision to gap_rel_valid
  localparam int PORT_TURN = 8;  // port turnaround after a transfer or withdrawal of another slot
  localparam int FORCE_RISE = 2 + REL_RISE + 4;

  localparam int ST_FREE = 0;
  localparam int ST_TENT = 1;
  localparam int ST_REAL = 2;
  localparam int ST_RELEASED = 3;

  // CLOCK AND DUT
  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic rst_n;
  logic clear;
  logic rng_valid;
  logic [1:0] rng_kind;
  logic [5:0] rng_channel;
  logic [1:0] rng_slot;
  logic [63:0] rng_first;
  logic [63:0] rng_end;
  logic rng_force_valid;
  logic [5:0] rng_force_channel;
  logic [63:0] fec_busy;
  logic fec_fail_valid;
  logic [5:0] fec_fail_channel;
  wire gap_req_valid;
  logic gap_req_ready;
  wire [5:0] gap_req_channel;
  wire [1:0] gap_req_slot;
  wire [63:0] gap_req_first;
  wire [15:0] gap_req_count;
  wire gap_req_retry;
  wire gap_rel_valid;
  logic gap_rel_ready;
  wire [5:0] gap_rel_channel;
  wire [1:0] gap_rel_slot;
  wire [1:0] gap_rel_reason;
  logic [63:0] csr_chan_fec;
  logic [64*3-1:0] csr_chan_prof;
  logic [8*HFH_PROF_W-1:0] csr_prof;
  logic [15:0] csr_skew_window;
  logic [23:0] csr_fec_wait;
  logic [23:0] csr_gap_timeout;
  logic [3:0] csr_retry_limit;
  logic [23:0] csr_req_retry;
  logic [23:0] csr_hold_timeout;

  hfh_gap dut (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .rng_valid(rng_valid),
      .rng_kind(rng_kind),
      .rng_channel(rng_channel),
      .rng_slot(rng_slot),
      .rng_first(rng_first),
      .rng_end(rng_end),
      .rng_force_valid(rng_force_valid),
      .rng_force_channel(rng_force_channel),
      .rng_force_keep(1'b0),
      .fec_busy(fec_busy),
      .fec_fail_valid(fec_fail_valid),
      .fec_fail_channel(fec_fail_channel),
      .gap_req_valid(gap_req_valid),
      .gap_req_ready(gap_req_ready),
      .gap_req_channel(gap_req_channel),
      .gap_req_slot(gap_req_slot),
      .gap_req_first(gap_req_first),
      .gap_req_count(gap_req_count),
      .gap_req_retry(gap_req_retry),
      .gap_rel_valid(gap_rel_valid),
      .gap_rel_ready(gap_rel_ready),
      .gap_rel_channel(gap_rel_channel),
      .gap_rel_slot(gap_rel_slot),
      .gap_rel_reason(gap_rel_reason),
      .csr_chan_fec(csr_chan_fec),
      .csr_chan_prof(csr_chan_prof),
      .csr_prof(csr_prof),
      .csr_skew_window(csr_skew_window),
      .csr_fec_wait(csr_fec_wait),
      .csr_gap_timeout(csr_gap_timeout),
      .csr_retry_limit(csr_retry_limit),
      .csr_req_retry(csr_req_retry),
      .csr_hold_timeout(csr_hold_timeout)
  );

  // REFERENCE SLOT STATE
  typedef struct {
    int state;
    longint t_real;
    longint t_close;
    longint first;
    longint last_end;
    longint prev_first;
    longint prev_end;
    longint t_update;
    int order;
    int nreq;
    longint t_xfer;
    longint t_offer;  // first cycle of the current request offer
    bit req_shown;
    bit rel_shown;
    longint due;  // an offer of some kind must show by this cycle
    longint excuse;  // cycles the ports were busy with other slots
    bit forced;
    longint t_force;
    // outcome, kept for the directed tests until the slot is opened again
    int total_req;
    int total_retry;
    int rel_reason;
    longint t_rel;
    longint t_first_req;
  } slot_t;

  slot_t sl[SLOTS];
  longint cycle;
  int errors;
  int checks;
  int order_count;
  int req_xfers;
  int rel_xfers;
  string test_name;
  string res_path;
  int unsigned rng_state;
  longint max_cycles;

  // per channel FEC view
  longint busy_change[64];
  longint ch_event_at[64];
  int trace_channel;
  bit port_drop;
  bit rel_was;
  bit req_was;
  bit rel_x_was;
  bit req_x_was;
  longint fail_time[64];

  // hold model: closes it owes after a release
  typedef struct {
    longint at;
    int index;
  } close_t;
  close_t close_q[$];
  bit hold_auto_close;

  // events queued for the coming cycles, one per cycle
  typedef struct {
    int kind;
    int index;
    longint first;
    longint last_end;
  } ev_t;
  ev_t ev_q[$];
  bit force_next;
  int force_channel_next;
  bit fail_next;
  int fail_channel_next;
  int req_ready_pct;
  int rel_ready_pct;
  bit in_reset;

  // RANDOM
  function automatic int unsigned rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int unsigned urand(int unsigned n);
    if (n == 0) return 0;
    return rnd() % n;
  endfunction

  function automatic void fail(string msg);
    errors++;
    if (errors <= 30) $display("ERROR cycle %0d: %s", cycle, msg);
  endfunction

  function automatic string slot_name(int index);
    return $sformatf("ch %0d slot %0d", index / 4, index % 4);
  endfunction

  // SETTINGS
  function automatic int seq_width(int ch);
    int p;
    int w;
    p = csr_chan_prof[ch*3+:3];
    w = csr_prof[p*HFH_PROF_W+HFH_PF_SEQ_W+:4];
    if (w < 1 || w > 8) w = 8;
    return w;
  endfunction

  function automatic longint unsigned span_count(int index, longint first, longint last_end);
    longint unsigned span;
    int w;
    w = seq_width(index / 4);
    span = longint'(last_end) - longint'(first);
    if (w < 8) span = span & ((64'd1 << (8 * w)) - 1);
    if (span > 65535) span = 65535;
    return span;
  endfunction

  // True when sequence a lies before b by the serial compare of the channel's width.
  function automatic bit seq_before(int ch, longint a, longint b);
    bit [63:0] diff;
    bit [63:0] half;
    int w;
    w = seq_width(ch);
    diff = 64'(b) - 64'(a);
    half = 64'd1 << (8 * w - 1);
    if (w < 8) diff = diff & ((64'd1 << (8 * w)) - 1);
    return diff != 0 && diff < half;
  endfunction

  function automatic longint skew();
    return longint'(csr_skew_window);
  endfunction

  // True when the FEC wait applies for certain, false when it is certainly skipped; unsure
  // is reported through the second output.
  function automatic bit fec_expected(int index, output bit unsure);
    int ch;
    ch = index / 4;
    unsure = 0;
    if (!csr_chan_fec[ch]) return 0;
    if (busy_change[ch] >= sl[index].t_real - 4) unsure = 1;
    if (fail_time[ch] >= 0 && fail_time[ch] + 520 >= sl[index].t_real) unsure = 1;
    return fec_busy[ch];
  endfunction

  // Latest cycle for the next offer of the slot, counted without port contention.
  function automatic longint next_due(int index);
    longint due;
    longint decl_hi;
    longint hold_hi;
    bit unsure;
    bit fec;
    slot_t s;
    s = sl[index];
    decl_hi = s.t_real + skew() + SCAN_LATE;
    hold_hi = s.t_real + ((csr_hold_timeout > skew()) ? longint'(csr_hold_timeout) : skew()) +
        SCAN_LATE + REL_RISE;
    due = hold_hi;
    if (s.nreq == 0) begin
      fec = fec_expected(index, unsure);
      if (fec || unsure) begin
        if (decl_hi + csr_fec_wait + SCAN_LATE + REQ_RISE < due)
          due = decl_hi + csr_fec_wait + SCAN_LATE + REQ_RISE;
        if (fail_time[index/4] >= s.t_real + skew() + SCAN_LATE &&
            fail_time[index/4] + SCAN_LATE + REQ_RISE < due)
          due = fail_time[index/4] + SCAN_LATE + REQ_RISE;
        if (decl_hi + csr_gap_timeout + SCAN_LATE + REL_RISE < due)
          due = decl_hi + csr_gap_timeout + SCAN_LATE + REL_RISE;
      end else begin
        if (decl_hi + REQ_RISE < due) due = decl_hi + REQ_RISE;
      end
    end else begin
      if (s.t_xfer + csr_req_retry + SCAN_LATE + REQ_RISE < due)
        due = s.t_xfer + csr_req_retry + SCAN_LATE + REQ_RISE;
      if (decl_hi + csr_gap_timeout + SCAN_LATE + REL_RISE < due)
        due = decl_hi + csr_gap_timeout + SCAN_LATE + REL_RISE;
    end
    if (s.forced && s.t_force < NEVER - 1000 && s.t_force + FORCE_RISE < due) due = s.t_force + FORCE_RISE;
    return due;
  endfunction

  function automatic void rearm(int index);
    sl[index].due = next_due(index);
    sl[index].excuse = 0;
  endfunction

  // MODEL UPDATES FOR EVENTS SENT
  function automatic void apply_event(ev_t e);
    int i;
    i = e.index;
    case (e.kind)
      HFH_RNG_OPEN: begin
        if (sl[i].state != ST_FREE) fail($sformatf("testbench opened used %s", slot_name(i)));
        sl[i].state = ST_TENT;
        sl[i].first = e.first;
        sl[i].last_end = e.last_end;
        sl[i].prev_first = e.first;
        sl[i].prev_end = e.last_end;
        sl[i].t_update = cycle;
        sl[i].nreq = 0;
        sl[i].req_shown = 0;
        sl[i].rel_shown = 0;
        sl[i].forced = 0;
        sl[i].due = NEVER;
        sl[i].total_req = 0;
        sl[i].total_retry = 0;
        sl[i].rel_reason = -1;
        sl[i].t_rel = -1;
        sl[i].t_first_req = -1;
        sl[i].t_real = -1;
      end
      HFH_RNG_REAL, HFH_RNG_UPDATE: begin
        sl[i].prev_first = sl[i].first;
        sl[i].prev_end = sl[i].last_end;
        sl[i].first = e.first;
        sl[i].last_end = e.last_end;
        sl[i].t_update = cycle;
        if (e.kind == HFH_RNG_REAL && sl[i].state == ST_TENT) begin
          sl[i].state = ST_REAL;
          sl[i].t_real = cycle;
          sl[i].order = order_count++;
          rearm(i);
        end
      end
      default: begin
        sl[i].state = ST_FREE;
        sl[i].t_close = cycle;
        sl[i].due = NEVER;
        sl[i].req_shown = 0;
        sl[i].rel_shown = 0;
      end
    endcase
  endfunction

  // Oldest real range of a channel that is still open, or -1.
  function automatic int oldest_real(int ch);
    int best;
    best = -1;
    for (int k = 0; k < 4; k++) begin
      int i;
      i = ch * 4 + k;
      if ((sl[i].state == ST_REAL || sl[i].state == ST_RELEASED) &&
          (best < 0 || sl[i].order < sl[best].order))
        best = i;
    end
    return best;
  endfunction

  // A force may or may not see events of its channel from the two cycles before it, so any
  // real range of the channel may then be released for overflow and none is required.
  // gap_force checks the documented order at a distance of two cycles on its own.
  function automatic void apply_force(int ch);
    int i;
    if (cycle - ch_event_at[ch] <= 2) begin
      for (int k = 0; k < 4; k++) begin
        if (sl[ch*4+k].state == ST_REAL && !sl[ch*4+k].forced) begin
          sl[ch*4+k].forced = 1;
          sl[ch*4+k].t_force = NEVER - 100;
        end
      end
      return;
    end
    i = oldest_real(ch);
    if (i < 0 || sl[i].state != ST_REAL || sl[i].rel_shown || (sl[i].forced && sl[i].t_force < NEVER - 1000)) return;
    sl[i].forced = 1;
    sl[i].t_force = cycle;
    if (sl[i].due > cycle + FORCE_RISE) begin
      sl[i].due = cycle + FORCE_RISE;
      sl[i].excuse = 0;
    end
  endfunction

  function automatic void flush_model();
    for (int i = 0; i < SLOTS; i++) begin
      sl[i].state = ST_FREE;
      sl[i].due = NEVER;
      sl[i].req_shown = 0;
      sl[i].rel_shown = 0;
      sl[i].forced = 0;
      sl[i].t_close = cycle;
    end
    close_q.delete();
    ev_q.delete();
  endfunction

  // PORT CHECKS
  task automatic observe();
    int ri;
    int li;
    bit req_x;
    bit rel_x;
    ri = {gap_req_channel, gap_req_slot};
    li = {gap_rel_channel, gap_rel_slot};
    req_x = gap_req_valid && gap_req_ready;
    rel_x = gap_rel_valid && gap_rel_ready;

    if (!rst_n || clear) begin
      if (in_reset && (gap_req_valid !== 1'b0 || gap_rel_valid !== 1'b0))
        fail("request or release valid during reset or clear");
      return;
    end

    if (trace_channel >= 0) begin
      if (rng_valid && (rng_channel == trace_channel || trace_channel == 99))
        $display("%0d: event %0d slot %0d [%0d,%0d)", cycle, rng_kind, rng_slot, rng_first, rng_end);
      if (req_x && (gap_req_channel == trace_channel || trace_channel == 99))
        $display("%0d: request slot %0d retry %0d", cycle, gap_req_slot, gap_req_retry);
      if (rel_x && (gap_rel_channel == trace_channel || trace_channel == 99))
        $display("%0d: release slot %0d reason %0d", cycle, gap_rel_slot, gap_rel_reason);
      if (rng_force_valid && (rng_force_channel == trace_channel || trace_channel == 99)) $display("%0d: force %0d", cycle, rng_force_channel);
      if (fec_fail_valid && fec_fail_channel == trace_channel) $display("%0d: FEC failure", cycle);
      if (trace_channel == 99 && (gap_rel_valid || gap_req_valid))
        $display("%0d: req %0d %0d/%0d ready %0d rel %0d %0d/%0d ready %0d", cycle, gap_req_valid,
                 gap_req_channel, gap_req_slot, gap_req_ready, gap_rel_valid, gap_rel_channel,
                 gap_rel_slot, gap_rel_ready);
    end

    // request offer
    if (gap_req_valid === 1'b1) begin
      slot_t s;
      s = sl[ri];
      if (s.state != ST_REAL) begin
        if (!(s.state == ST_FREE && s.t_close == cycle) || req_x)
          fail($sformatf("request offered for %s in state %0d", slot_name(ri), s.state));
      end else if (!s.req_shown) begin
        longint lo;
        bit unsure;
        bit fec;
        sl[ri].req_shown = 1;
        sl[ri].t_offer = cycle;
        sl[ri].due = NEVER;
        checks++;
        if (gap_req_retry !== (s.nreq > 0))
          fail($sformatf("%s: retry flag %0d after %0d requests", slot_name(ri), gap_req_retry, s.nreq));
        if (s.nreq >= csr_retry_limit)
          fail($sformatf("%s: request %0d beyond RETRY_LIMIT %0d", slot_name(ri), s.nreq + 1, csr_retry_limit));
        if (s.nreq == 0) begin
          fec = fec_expected(ri, unsure);
          lo = s.t_real + skew();
          if (fec && !unsure && !(fail_time[ri/4] >= s.t_real)) lo = lo + csr_fec_wait;
        end else begin
          lo = s.t_xfer + csr_req_retry;
        end
        if (cycle < lo)
          fail($sformatf("%s: request %0d shown at %0d, not before %0d", slot_name(ri), s.nreq + 1, cycle, lo));
      end
      if (sl[ri].state == ST_REAL) begin
        longint cnt;
        cnt = span_count(ri, sl[ri].first, sl[ri].last_end);
        if (gap_req_count == 16'd0) fail($sformatf("%s: request for 0 messages", slot_name(ri)));
        if (req_x && !(gap_req_first === sl[ri].first[63:0] && gap_req_count === cnt[15:0]) &&
            !(cycle - sl[ri].t_update < 8 && gap_req_first === sl[ri].prev_first[63:0] &&
              gap_req_count === 16'(span_count(ri, sl[ri].prev_first, sl[ri].prev_end))))
          fail($sformatf("%s: request first %0d count %0d, expected %0d %0d", slot_name(ri),
                         gap_req_first, gap_req_count, sl[ri].first, cnt));
      end
    end

    // release offer
    if (gap_rel_valid === 1'b1) begin
      slot_t s;
      s = sl[li];
      if (s.state != ST_REAL) begin
        if (!(s.state == ST_FREE && s.t_close == cycle) || rel_x)
          fail($sformatf("release offered for %s in state %0d", slot_name(li), s.state));
      end else if (!s.rel_shown) begin
        bit ok;
        longint decl_lo;
        sl[li].rel_shown = 1;
        sl[li].due = NEVER;
        checks++;
        decl_lo = s.t_real + skew();
        ok = 0;
        case (gap_rel_reason)
          HFH_REL_OVERFLOW: ok = s.forced;
          HFH_REL_RETRIES:
          ok = cycle >= decl_lo && s.nreq == csr_retry_limit &&
              (s.nreq == 0 || cycle >= s.t_xfer + csr_req_retry);
          HFH_REL_TIMEOUT:
          ok = cycle >= decl_lo && (cycle >= s.t_real + csr_hold_timeout ||
                                    cycle >= decl_lo + csr_gap_timeout);
          default: ok = 0;
        endcase
        if (!ok)
          fail($sformatf("%s: release reason %0d at %0d not allowed (real at %0d, %0d requests, last at %0d, forced %0d)",
                         slot_name(li), gap_rel_reason, cycle, s.t_real, s.nreq, s.t_xfer, s.forced));
      end
    end

    // transfers
    if (req_x && sl[ri].state == ST_REAL) begin
      req_xfers++;
      sl[ri].nreq++;
      sl[ri].total_req++;
      if (gap_req_retry) sl[ri].total_retry++;
      if (sl[ri].t_first_req < 0) sl[ri].t_first_req = sl[ri].t_offer;
      sl[ri].t_xfer = cycle;
      sl[ri].req_shown = 0;
      if (!sl[ri].rel_shown) rearm(ri);
    end
    if (rel_x && sl[li].state == ST_REAL) begin
      rel_xfers++;
      sl[li].state = ST_RELEASED;
      sl[li].rel_reason = gap_rel_reason;
      sl[li].t_rel = cycle;
      sl[li].due = NEVER;
      if (hold_auto_close) release_closes(li);
    end

    // a request offer that disappeared without a transfer
    for (int i = 0; i < SLOTS; i++) begin
      // A request may fall when its range is released, so a release must follow soon.
      if (sl[i].req_shown && !(gap_req_valid && ri == i)) begin
        sl[i].req_shown = 0;
        if (sl[i].state == ST_REAL && !sl[i].rel_shown) begin
          sl[i].due = cycle + 4 + REL_RISE;
          sl[i].excuse = 0;
        end
      end
      if (sl[i].rel_shown && sl[i].state == ST_REAL && !(gap_rel_valid && li == i)) begin
        fail($sformatf("%s: release withdrawn while the range is open", slot_name(i)));
        sl[i].rel_shown = 0;
      end
    end

    // lateness
    port_drop = (rel_was && !gap_rel_valid && !rel_x_was) || (req_was && !gap_req_valid && !req_x_was);
    rel_was = gap_rel_valid;
    req_was = gap_req_valid;
    rel_x_was = rel_x;
    req_x_was = req_x;
    for (int i = 0; i < SLOTS; i++) begin
      if (sl[i].due != NEVER) begin
        // Every transfer of another slot costs the port a few cycles of turnaround.
        if ((gap_req_valid && ri != i) || (gap_rel_valid && li != i)) sl[i].excuse++;
        if ((req_x && ri != i) || (rel_x && li != i) || port_drop) sl[i].excuse += PORT_TURN;
        if (cycle > sl[i].due + sl[i].excuse) begin
          fail($sformatf("%s: nothing shown by %0d (real at %0d, %0d requests, last at %0d, forced %0d, FEC %0d busy %0d since %0d, failure at %0d)",
                         slot_name(i), sl[i].due, sl[i].t_real, sl[i].nreq, sl[i].t_xfer, sl[i].forced,
                         csr_chan_fec[i/4], fec_busy[i/4], busy_change[i/4], fail_time[i/4]));
          sl[i].due = NEVER;
        end
      end
    end
  endtask

  // Closes that hold owes after a release: the range and every open range below it.
  function automatic void release_closes(int index);
    int ch;
    ch = index / 4;
    for (int k = 0; k < 4; k++) begin
      int i;
      i = ch * 4 + k;
      if (i == index || ((sl[i].state == ST_REAL || sl[i].state == ST_RELEASED || sl[i].state == ST_TENT) &&
                         seq_before(ch, sl[i].first, sl[index].first))) begin
        close_t c;
        c.at = cycle + 1 + urand(12);
        c.index = i;
        close_q.push_back(c);
      end
    end
  endfunction

  // ONE CYCLE
  bit running;

  task automatic drive();
    rng_valid = 0;
    rng_force_valid = 0;
    fec_fail_valid = 0;
    for (int k = 0; k < close_q.size(); k++) begin
      if (!rst_n || clear) break;
      if (sl[close_q[k].index].state == ST_FREE) begin
        close_q.delete(k);
        break;
      end
      if (close_q[k].at <= cycle && sl[close_q[k].index].state != ST_FREE) begin
        ev_t e;
        e.kind = HFH_RNG_CLOSE;
        e.index = close_q[k].index;
        e.first = 0;
        e.last_end = 0;
        close_q.delete(k);
        ev_q.push_front(e);
        break;
      end
    end
    if (ev_q.size() > 0 && rst_n && !clear) begin
      ev_t e;
      e = ev_q.pop_front();
      // Drop an event that a close of the hold model made stale.
      if ((e.kind == HFH_RNG_CLOSE && sl[e.index].state == ST_FREE) ||
          (e.kind == HFH_RNG_OPEN && sl[e.index].state != ST_FREE) ||
          (e.kind != HFH_RNG_OPEN && e.kind != HFH_RNG_CLOSE && sl[e.index].state == ST_FREE)) begin
      end else begin
        rng_valid = 1;
        rng_kind = e.kind[1:0];
        rng_channel = 6'(e.index / 4);
        rng_slot = 2'(e.index % 4);
        rng_first = e.first;
        rng_end = e.last_end;
        ch_event_at[e.index/4] = cycle;
        apply_event(e);
      end
    end
    if (force_next) begin
      rng_force_valid = 1;
      rng_force_channel = force_channel_next[5:0];
      apply_force(force_channel_next);
      force_next = 0;
    end
    if (fail_next) begin
      fec_fail_valid = 1;
      fec_fail_channel = fail_channel_next[5:0];
      fail_time[fail_channel_next] = cycle;
      for (int k = 0; k < 4; k++)
        if (sl[fail_channel_next*4+k].state == ST_REAL && !sl[fail_channel_next*4+k].req_shown &&
            sl[fail_channel_next*4+k].nreq == 0 && sl[fail_channel_next*4+k].due != NEVER &&
            !sl[fail_channel_next*4+k].forced)
          sl[fail_channel_next*4+k].due = next_due(fail_channel_next * 4 + k);
      fail_next = 0;
    end
    gap_req_ready = urand(100) < req_ready_pct;
    gap_rel_ready = urand(100) < rel_ready_pct;
  endtask

  task automatic cycle_work();
    drive();
    #0.2;
    observe();
    cycle++;
  endtask

  always @(negedge clk) begin
    if (running) cycle_work();
  end

  task automatic tick();
    @(posedge clk);
    if (cycle > max_cycles) begin
      fail("watchdog");
      finish_test();
    end
  endtask

  task automatic idle(int n);
    repeat (n) tick();
  endtask

  // STIMULUS
  function automatic int idx(int ch, int s);
    return ch * 4 + s;
  endfunction

  function automatic void send(int kind, int ch, int s, longint first = 0, longint last_end = 0);
    ev_t e;
    e.kind = kind;
    e.index = idx(ch, s);
    e.first = first;
    e.last_end = last_end;
    ev_q.push_back(e);
  endfunction

  // A range as hold reports it once a held packet beyond it passed its check
  function automatic void open_real(int ch, int s, longint first, longint last_end);
    send(HFH_RNG_OPEN, ch, s, first, last_end);
    send(HFH_RNG_REAL, ch, s, first, last_end);
  endfunction

  task automatic wait_events();
    while (ev_q.size() > 0) tick();
    tick();
  endtask

  function automatic void force_release(int ch);
    force_next = 1;
    force_channel_next = ch;
  endfunction

  function automatic void fec_failure(int ch);
    fail_next = 1;
    fail_channel_next = ch;
  endfunction

  function automatic void set_busy(int ch, bit value);
    if (fec_busy[ch] != value) busy_change[ch] = cycle;
    fec_busy[ch] = value;
    for (int k = 0; k < 4; k++)
      if (sl[ch*4+k].state == ST_REAL && sl[ch*4+k].nreq == 0 && !sl[ch*4+k].req_shown &&
          sl[ch*4+k].due != NEVER && !sl[ch*4+k].forced)
        sl[ch*4+k].due = next_due(ch * 4 + k);
  endfunction

  task automatic set_timers(int skew_window, int fec_wait, int gap_timeout, int retry_limit,
                            int req_retry, int hold_timeout);
    csr_skew_window = skew_window[15:0];
    csr_fec_wait = fec_wait[23:0];
    csr_gap_timeout = gap_timeout[23:0];
    csr_retry_limit = retry_limit[3:0];
    csr_req_retry = req_retry[23:0];
    csr_hold_timeout = hold_timeout[23:0];
  endtask

  // Runs until every range is free or the limit passes.
  task automatic settle(int limit = 400000);
    int n;
    n = 0;
    while (n < limit) begin
      bit busy;
      busy = ev_q.size() > 0 || close_q.size() > 0;
      for (int i = 0; i < SLOTS; i++) if (sl[i].state == ST_REAL || sl[i].state == ST_RELEASED) busy = 1;
      if (!busy) break;
      tick();
      n++;
    end
    if (n >= limit) begin
      fail("ranges still open at the end of the run");
      for (int i = 0; i < SLOTS; i++)
        if (sl[i].state != ST_FREE)
          $display("  %s state %0d real at %0d, %0d requests, release %0d at %0d", slot_name(i),
                   sl[i].state, sl[i].t_real, sl[i].nreq, sl[i].rel_reason, sl[i].t_rel);
    end
    idle(4);
  endtask

  task automatic run_for(int n);
    idle(n);
  endtask

  // OUTCOME CHECKS
  function automatic void expect_outcome(int ch, int s, int requests, int reason);
    int i;
    i = idx(ch, s);
    checks++;
    if (sl[i].total_req != requests || sl[i].rel_reason != reason)
      fail($sformatf("%s: %0d requests and release reason %0d, expected %0d and %0d", slot_name(i),
                     sl[i].total_req, sl[i].rel_reason, requests, reason));
    if (requests > 0 && sl[i].total_retry != requests - 1)
      fail($sformatf("%s: %0d retries, expected %0d", slot_name(i), sl[i].total_retry, requests - 1));
  endfunction

  function automatic void expect_window(string what, longint seen, longint lo, longint hi);
    checks++;
    if (seen < lo || seen > hi)
      fail($sformatf("%s at %0d, expected within [%0d, %0d]", what, seen, lo, hi));
  endfunction

  function automatic void expect_unreleased(int ch, int s);
    checks++;
    if (sl[idx(ch, s)].rel_reason != -1 || sl[idx(ch, s)].total_req != 0)
      fail($sformatf("%s: %0d requests, release %0d, expected none", slot_name(idx(ch, s)),
                     sl[idx(ch, s)].total_req, sl[idx(ch, s)].rel_reason));
  endfunction

  task automatic finish_test();
    int fd;
    string verdict;
    if (checks == 0) fail("nothing was checked");
    verdict = (errors == 0) ? "PASS" : $sformatf("FAIL %0d errors", errors);
    $display("settings: skew %0d FEC wait %0d gap timeout %0d retries %0d retry %0d hold timeout %0d",
             csr_skew_window, csr_fec_wait, csr_gap_timeout, csr_retry_limit, csr_req_retry, csr_hold_timeout);
    $display("%s: %s (%0d checks, %0d requests, %0d releases, %0d cycles)", test_name, verdict,
             checks, req_xfers, rel_xfers, cycle);
    if (res_path != "") begin
      fd = $fopen(res_path, "w");
      $fdisplay(fd, "%s", verdict);
      $fdisplay(fd, "%0d checks, %0d requests, %0d releases, %0d cycles", checks, req_xfers,
                rel_xfers, cycle);
      $fclose(fd);
    end
    $finish;
  endtask

  // RESETS
  task automatic datapath_clear(int n);
    clear = 1;
    in_reset = 0;
    tick();
    flush_model();
    in_reset = 1;
    idle(n - 1);
    clear = 0;
    in_reset = 0;
  endtask

  task automatic hard_reset(int n);
    rst_n = 0;
    in_reset = 0;
    tick();
    flush_model();
    in_reset = 1;
    idle(n - 1);
    rst_n = 1;
    in_reset = 0;
  endtask

  `include "gap_tests.svh"

  // MAIN
  initial begin
    int unsigned seed;
    errors = 0;
    checks = 0;
    cycle = 0;
    order_count = 0;
    req_xfers = 0;
    rel_xfers = 0;
    max_cycles = 3000000;
    if (!$value$plusargs("test=%s", test_name)) test_name = "gap_skew_request";
    if (!$value$plusargs("res=%s", res_path)) res_path = "";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("trace=%d", trace_channel)) trace_channel = -1;
    rng_state = 32'h9E37_79B9 ^ (seed * 32'h85EB_CA6B);
    if (rng_state == 0) rng_state = 1;
    for (int c = 0; c < 64; c++) begin
      busy_change[c] = -100000;
      ch_event_at[c] = -100000;
      fail_time[c] = -100000;
    end
    flush_model();
    for (int i = 0; i < SLOTS; i++) begin
      sl[i].rel_reason = -1;
      sl[i].total_req = 0;
      sl[i].order = 0;
    end
    rst_n = 0;
    clear = 0;
    in_reset = 1;
    rng_valid = 0;
    rng_kind = 0;
    rng_channel = 0;
    rng_slot = 0;
    rng_first = 0;
    rng_end = 0;
    rng_force_valid = 0;
    rng_force_channel = 0;
    fec_busy = '0;
    fec_fail_valid = 0;
    fec_fail_channel = 0;
    gap_req_ready = 1;
    gap_rel_ready = 1;
    req_ready_pct = 100;
    rel_ready_pct = 100;
    force_next = 0;
    fail_next = 0;
    hold_auto_close = 1;
    csr_chan_fec = '0;
    csr_chan_prof = '0;
    for (int p = 0; p < 8; p++) begin
      logic [HFH_PROF_W-1:0] pr;
      pr = '0;
      pr[HFH_PF_SEQ_W+:4] = (p == 0) ? 4'd8 : 4'(p);
      csr_prof[p*HFH_PROF_W+:HFH_PROF_W] = pr;
    end
    set_timers(256, 20000, 196608, 3, 16384, 196608);
    running = 1;
    idle(3);
    rst_n = 1;
    in_reset = 0;
    idle(3);
    run_test(test_name);
    finish_test();
  end

endmodule
