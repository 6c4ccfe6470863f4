localparam bit [79:0] S1 = 80'h31;
localparam bit [79:0] S2 = 80'h32;

localparam int FLAG_REC = 3'b100;
localparam int FLAG_REC_SESSION = 3'b110;
localparam int FLAG_REC_GAP = 3'b101;

// IN ORDER
task automatic test_in_order();
  // first packet of a channel
  fix_send(3, S1, 500, 4);
  expect_fix(ACT_DIRECT, 500, 0, FLAG_REC_SESSION);
  wait_slot0();
  idle(12);
  check_stat(3, 1, 504, 0);

  // line, then rebuilt packets in order
  data(LA, 1, S1, 100, 5);
  expect_dec(LA, ACT_DIRECT, 100, 0, 3'b010);
  idle(12);
  fix_send(1, S1, 105, 3);
  expect_fix(ACT_DIRECT, 105, 0, FLAG_REC);
  wait_slot0();
  idle(12);
  fix_send(1, S1, 106, 6);
  expect_fix(ACT_DIRECT, 108, 2, FLAG_REC);
  wait_slot0();
  idle(12);
  check_stat(1, 1, 112, 0);

  // back to back while earlier ones are still in the fix lane
  lane_stop[FIX] = 1;
  fix_send(1, S1, 112, 2);
  fix_send(1, S1, 114, 2);
  fix_send(1, S1, 116, 2);
  expect_fix(ACT_DIRECT, 112, 0, FLAG_REC);
  expect_fix(ACT_DIRECT, 114, 0, FLAG_REC);
  expect_fix(ACT_DIRECT, 116, 0, FLAG_REC);
  wait_slot0();
  check_stat(1, 1, 118, 3);
  lane_stop[FIX] = 0;
  idle(20);
  check_stat(1, 1, 118, 0);
  data(LB, 1, S1, 118, 4);
  expect_dec(LB, ACT_DIRECT, 118, 0, 3'b000);
  idle(12);

  // wrap at a 1-byte width
  set_channel_profile(7, 1);
  data(LA, 7, S1, 250, 4);
  expect_dec(LA, ACT_DIRECT, 250, 0, 3'b010);
  idle(12);
  fix_send(7, S1, 254, 4);
  expect_fix(ACT_DIRECT, 254, 0, FLAG_REC);
  wait_slot0();
  idle(12);
  check_stat(7, 1, 2, 0);
  data(LR, 7, S1, 2, 3);
  expect_dec(LR, ACT_DIRECT, 2, 0, 3'b000);
  idle(12);
endtask

// DUPLICATES
task automatic test_duplicate();
  data(LA, 2, S1, 1000, 10);
  expect_dec(LA, ACT_DIRECT, 1000, 0, 3'b010);
  idle(12);
  fix_send(2, S1, 1000, 10);
  fix_send(2, S1, 995, 5);
  fix_send(2, S1, 1009, 1);
  fix_send(2, S1, 1009, 2);
  expect_fix(ACT_DISCARD);
  expect_fix(ACT_DISCARD);
  expect_fix(ACT_DISCARD);
  expect_fix(ACT_DIRECT, 1010, 1, FLAG_REC);
  wait_slot0();
  idle(12);
  check_stat(2, 1, 1011, 0);

  // across the wrap of a 2-byte width
  set_channel_profile(9, 2);
  data(LA, 9, S1, 65530, 10);
  expect_dec(LA, ACT_DIRECT, 65530, 0, 3'b010);
  idle(12);
  fix_send(9, S1, 65534, 6);
  fix_send(9, S1, 0, 4);
  fix_send(9, S1, 3, 1);
  fix_send(9, S1, 4, 1);
  expect_fix(ACT_DISCARD);
  expect_fix(ACT_DISCARD);
  expect_fix(ACT_DISCARD);
  expect_fix(ACT_DIRECT, 4, 0, FLAG_REC);
  wait_slot0();
  idle(12);
  check_stat(9, 1, 5, 0);

  // previous session after a switch
  data(LA, 2, S2, 1, 3);
  expect_dec(LA, ACT_HOLD, 1, 0, 3'b010);
  idle(12);
  session_start(2, 1);
  idle(12);
  fix_send(2, S1, 1011, 2);
  fix_send(2, S2, 1, 3);
  expect_fix(ACT_DISCARD);
  expect_fix(ACT_DISCARD);
  wait_slot0();
  idle(12);
  check_stat(2, 1, 4, 0);
endtask

// BEYOND E
task automatic test_beyond();
  bit [3:0] tag;
  data(LA, 4, S1, 10, 5);
  expect_dec(LA, ACT_DIRECT, 10, 0, 3'b010);
  idle(12);
  fix_send(4, S1, 20, 5);
  expect_fix(ACT_HOLD, 20, 0, FLAG_REC);
  wait_slot0();
  idle(12);
  release_expect(4, 20, ACT_DIRECT);
  offer_kept(4, 20, ACT_DIRECT, 20, 0, FLAG_REC_GAP);
  idle(12);
  check_stat(4, 1, 25, 0);

  // pending winner on A
  tag = send(LA, KIND_DATA, 4, S1, 25, 5, 0, -1);
  expect_dec(LA, ACT_DIRECT, 25, 0, 3'b000);
  idle(3);
  fix_send(4, S1, 40, 2);
  fix_send(4, S1, 28, 5);
  expect_fix(ACT_HOLD, 40, 0, FLAG_REC);
  expect_fix(ACT_HOLD, 28, 0, FLAG_REC);
  wait_slot0();
  check_stat(4, 1, 30, 1);
  check_line(LA, tag, 0);
  idle(12);

  // packet of the channel in lane B
  lane_stop[LB] = 1;
  data(LB, 4, S1, 30, 2, 0, 0);
  expect_dec(LB, ACT_DIRECT, 30, 0, 3'b000);
  idle(6);
  fix_send(4, S1, 32, 2);
  expect_fix(ACT_HOLD, 32, 0, FLAG_REC);
  wait_slot0();
  check_stat(4, 1, 32, 1);
  lane_stop[LB] = 0;
  idle(15);

  // the held rebuilt packets in order, the second copy of 40 a duplicate
  offer_kept(4, 28, ACT_DIRECT, 32, 4, FLAG_REC);
  offer_kept(4, 32, ACT_DIRECT, 33, 1, FLAG_REC);
  release_expect(4, 40, ACT_DIRECT);
  offer_kept(4, 40, ACT_DIRECT, 40, 0, FLAG_REC_GAP);
  idle(12);

  // a line packet while the channel has one in the fix lane
  lane_stop[FIX] = 1;
  fix_send(4, S1, 42, 2);
  expect_fix(ACT_DIRECT, 42, 0, FLAG_REC);
  wait_slot0();
  idle(6);
  data(LA, 4, S1, 44, 2);
  expect_dec(LA, ACT_HOLD, 44, 0, 3'b000);
  idle(4);
  data(LB, 4, S1, 46, 2);
  expect_dec(LB, ACT_HOLD, 46, 0, 3'b000);
  idle(4);
  lane_stop[FIX] = 0;
  idle(15);
  offer_kept(4, 44, ACT_DIRECT, 44, 0, 3'b000);
  offer_kept(4, 46, ACT_DIRECT, 46, 0, 3'b000);
  idle(12);

  // session switch from the fix source, then a lagging line copy
  fix_send(4, S2, 7, 3);
  expect_fix(ACT_HOLD, 7, 0, FLAG_REC_SESSION);
  wait_slot0();
  idle(12);
  session_start(4, 7, 1);
  idle(12);
  data(LA, 4, S1, 48, 2);
  expect_dec(LA, ACT_DISCARD);
  idle(12);
  check_stat(4, 1, 10, 0);
endtask

// READY
task automatic test_ready();
  longint unsigned start;
  longint unsigned taken_at;

  // six cycles of line headers, the rebuilt header waits for the seventh
  data(LA, 6, S1, 0, 1);
  idle(12);
  start = cycle;
  fix_send(5, S1, 100, 2);
  expect_fix(ACT_DIRECT, 100, 0, FLAG_REC_SESSION);
  for (int i = 0; i < 6; i++) begin
    data(i % 4, 6, S1, 1 + i, 1, 0, 0);
    tick();
  end
  while (fix_q.size() > 0 && cycle < start + 50) tick();
  taken_at = fix_last_taken;
  checks++;
  if (taken_at != start + 6) fail($sformatf("rebuilt header taken in cycle %0d, expected %0d", taken_at, start + 6));
  idle(12);

  // line headers every other cycle, rebuilt headers in the gaps their handle allows
  for (int i = 0; i < 8; i++) fix_send(5, S1, 102 + 2 * i, 2);
  for (int i = 0; i < 8; i++) expect_fix(ACT_DIRECT, 102 + 2 * i, 0, FLAG_REC);
  for (int i = 0; i < 40; i++) begin
    if (i % 2 == 0) data((i / 2) % 2 == 0 ? LB : LR, 8, S1, 7 + i, 1, 0, 0);
    tick();
  end
  wait_slot0();
  idle(12);

  // quiesce holds it back, and it is taken once quiesce falls
  quiesce_next = 1;
  tick();
  fix_send(5, S1, 118, 2);
  idle(8);
  checks++;
  if (fix_q.size() != 1) fail("rebuilt header taken during quiesce");
  quiesce_next = 0;
  expect_fix(ACT_DIRECT, 118, 0, FLAG_REC);
  wait_slot0();
  idle(12);

  // long run of line headers on every line
  fix_send(5, S1, 120, 2);
  expect_fix(ACT_DIRECT, 120, 0, FLAG_REC);
  for (int i = 0; i < 40; i++) begin
    for (int l = 0; l < L; l++) data(l, 20 + l, S1, i, 1, 0, 0);
    tick();
  end
  wait_slot0();
  idle(12);
  check_stat(5, 1, 122, 0);
endtask

// RACES
task automatic test_race();
  bit [3:0] tag;
  data(LA, 8, S1, 0, 1);
  idle(12);

  // line copy in the offer cycle, so the rebuilt copy comes one cycle later as its shadow
  data(LA, 8, S1, 1, 4);
  fix_send(8, S1, 1, 4);
  expect_dec(LA, ACT_DIRECT, 1, 0, 3'b000);
  expect_fix(ACT_SHADOW, 1, 0, FLAG_REC);
  wait_slot0();
  idle(12);

  // rebuilt copy first, line copy the next cycle
  fix_send(8, S1, 5, 4);
  expect_fix(ACT_DIRECT, 5, 0, FLAG_REC);
  tick();
  data(LB, 8, S1, 5, 4);
  expect_dec(LB, ACT_DISCARD);
  idle(12);

  // rebuilt copy two cycles after the line copy, whose check then fails
  tag = send(LA, KIND_DATA, 8, S1, 9, 4, 0, -1);
  expect_dec(LA, ACT_DIRECT, 9, 0, 3'b000);
  idle(2);
  fix_send(8, S1, 9, 4);
  expect_fix(ACT_SHADOW, 9, 0, FLAG_REC);
  wait_slot0();
  idle(3);
  check_line(LA, tag, 1);
  idle(12);
  check_stat(8, 1, 9, 0);
  offer_kept(8, 9, ACT_DIRECT, 9, 0, FLAG_REC);
  idle(12);

  // overlapping rebuilt copy while the line winner is pending
  data(LA, 8, S1, 13, 5);
  fix_send(8, S1, 15, 5);
  expect_dec(LA, ACT_DIRECT, 13, 0, 3'b000);
  expect_fix(ACT_HOLD, 15, 0, FLAG_REC);
  wait_slot0();
  idle(12);
  offer_kept(8, 15, ACT_DIRECT, 18, 3, FLAG_REC);
  idle(12);

  // rebuilt copy and line copies on every line in consecutive cycles
  fix_send(8, S1, 20, 3);
  expect_fix(ACT_DIRECT, 20, 0, FLAG_REC);
  tick();
  data(LA, 8, S1, 20, 3);
  data(LB, 8, S1, 20, 3);
  data(LR, 8, S1, 20, 3);
  data(LREC, 8, S1, 20, 3);
  expect_dec(LA, ACT_DISCARD);
  expect_dec(LB, ACT_DISCARD);
  expect_dec(LR, ACT_DISCARD);
  expect_dec(LREC, ACT_DISCARD);
  idle(12);
  check_stat(8, 1, 23, 0);
endtask

// CHANNEL RESET
task automatic test_chan_reset();
  fix_send(10, S1, 50, 5);
  expect_fix(ACT_DIRECT, 50, 0, FLAG_REC_SESSION);
  lane_stop[FIX] = 1;
  wait_slot0();
  idle(4);
  channel_reset(10);
  tick();
  fix_send(10, S1, 55, 5);
  expect_fix(ACT_DISCARD);
  wait_slot0();
  data(LA, 10, S1, 55, 2);
  expect_dec(LA, ACT_DISCARD);
  idle(6);
  check_stat(10);
  checks++;
  if (chan_rst_busy !== 1'b1) fail("chan_rst_busy low while the fix lane holds the channel");

  // rebuilt header in the first cycle after the reset ends
  lane_stop[FIX] = 0;
  while (!(model.clear_q.size() > 0 && model.clear_q[0].due == cycle) && cycle < max_cycles) tick();
  fix_send(10, S2, 900, 3);
  expect_fix(ACT_DIRECT, 900, 0, FLAG_REC_SESSION);
  wait_slot0();
  idle(12);
  check_stat(10, 1, 903, 0);

  // reset request and rebuilt header in one cycle
  channel_reset(10);
  fix_send(10, S2, 903, 2);
  expect_fix(ACT_DISCARD);
  wait_slot0();
  idle(20);
  check_stat(10, 0);

  // reset of another channel leaves the fix source alone
  data(LA, 11, S1, 0, 2);
  idle(12);
  channel_reset(11);
  fix_send(12, S1, 70, 2);
  expect_fix(ACT_DIRECT, 70, 0, FLAG_REC_SESSION);
  wait_slot0();
  idle(20);
  check_stat(11, 0);
  check_stat(12, 1, 72, 0);
endtask

// QUIESCE, CLEAR AND RESET
task automatic test_quiesce();
  fix_send(13, S1, 10, 2);
  expect_fix(ACT_DIRECT, 10, 0, FLAG_REC_SESSION);
  wait_slot0();
  idle(12);

  // datapath clear as the register unit runs it: quiesce, then 16 cycles of clear
  quiesce_next = 1;
  idle(4);
  fix_send(13, S1, 12, 2);
  idle(3);
  clear_next = 1;
  idle(16);
  clear_next = 0;
  quiesce_next = 0;
  fix_send(13, S1, 12, 2);
  expect_fix(ACT_DIRECT, 12, 0, FLAG_REC_SESSION);
  tick();
  checks++;
  if (fix_q.size() != 0 || fix_last_taken != cycle - 1)
    fail("rebuilt header not taken in the first cycle after clear");
  idle(12);
  check_stat(13, 1, 14, 0);

  // a header taken in the cycle before clear is lost with the state
  fix_send(13, S1, 14, 2);
  tick();
  clear_next = 1;
  idle(16);
  clear_next = 0;
  idle(12);
  check_stat(13, 0);
endtask

// HARDWARE RESET
task automatic test_reset();
  // in mid-traffic, rebuilt headers offered through it
  fix_send(14, S1, 1, 3);
  lane_stop[FIX] = 1;
  wait_slot0();
  data(LA, 15, S1, 5, 2, 0, 6);
  tick();
  rst_next = 0;
  idle(1);
  fix_send(14, S1, 4, 3);
  fix_send(16, S1, 4, 3);
  idle(5);
  checks++;
  if (fix_q.size() != 2) fail($sformatf("%0d rebuilt headers taken during reset", 2 - fix_q.size()));
  fix_q.delete();
  lane_stop[FIX] = 0;

  // offered in the first cycle after reset
  rst_next = 1;
  fix_send(14, S1, 4, 3);
  expect_fix(ACT_DIRECT, 4, 0, FLAG_REC_SESSION);
  tick();
  checks++;
  if (fix_q.size() != 0 || fix_last_taken != cycle - 1)
    fail("rebuilt header not taken in the first cycle after reset");
  idle(12);
  check_stat(14, 1, 7, 0);
  check_stat(15, 0);
endtask

// RANDOM TRAFFIC
// Eight channels at widths 8, 1 and 2 bytes. Each line and the fix source send new packets
// or recent ones, so copies race, overlap and skip. The hold side offers what is held.
typedef struct {
  bit [79:0] session;
  longint unsigned seq;
  int unsigned count;
} venue_pkt_t;

task automatic test_random(int cycles, bit with_resets, int slow_lanes);
  int channels[8] = '{1, 2, 3, 4, 40, 41, 62, 63};
  int profiles[8] = '{0, 0, 1, 2, 0, 1, 2, 0};
  longint unsigned head[8];
  bit [79:0] session[8];
  venue_pkt_t recent[8][$];
  longint unsigned line_free[L];

  for (int i = 0; i < 8; i++) begin
    set_channel_profile(channels[i], profiles[i]);
    head[i] = urand(300);
    session[i] = 80'h100 + i;
  end
  for (int l = 0; l < L; l++) line_free[l] = 0;
  lat_min = 2;
  lat_max = slow_lanes;
  cand_auto = 1;
  divert_pct = 3;

  for (int n = 0; n < cycles; n++) begin
    // lines, whose headers are at least three cycles apart
    for (int l = 0; l < L; l++) begin
      if (cycle >= line_free[l] && urand(100) < 22) begin
        int i;
        int delay;
        venue_pkt_t p;
        i = urand(8);
        if (recent[i].size() == 0 || urand(100) < 30) begin
          p.session = session[i];
          p.seq = head[i] & model.mask(channels[i]);
          p.count = 1 + urand(5);
          head[i] += p.count;
          recent[i].push_back(p);
          if (recent[i].size() > 6) void'(recent[i].pop_front());
          if (urand(100) < 12) continue;  // lost on this line
        end else begin
          p = recent[i][urand(recent[i].size())];
        end
        delay = urand(3);
        data(l, channels[i], p.session, p.seq, p.count, urand(100) < 8, delay);
        line_free[l] = cycle + 3;
      end
    end

    // rebuilt packets
    if (fix_q.size() < 2 && urand(100) < 25) begin
      int i;
      venue_pkt_t p;
      i = urand(8);
      if (recent[i].size() == 0 || urand(100) < 25) begin
        p.session = session[i];
        p.seq = head[i] & model.mask(channels[i]);
        p.count = 1 + urand(5);
        head[i] += p.count;
        recent[i].push_back(p);
        if (recent[i].size() > 6) void'(recent[i].pop_front());
      end else begin
        p = recent[i][urand(recent[i].size())];
      end
      fix_send(channels[i], p.session, p.seq, p.count);
    end

    // session changes and channel resets
    if (urand(1000) < 3) begin
      int i;
      i = urand(8);
      session[i] = session[i] + 80'h1000;
      head[i] = urand(300);
    end
    if (with_resets && !model.reset_active && !cur_reset && urand(1000) < 4)
      channel_reset(channels[urand(8)]);

    for (int s = 0; s < S; s++) lane_stop[s] = slow_lanes > 20 && urand(100) < 10;
    tick();
  end
  for (int s = 0; s < S; s++) lane_stop[s] = 0;
  drain();
  drain_hold(5000);
  cand_auto = 0;
  drain();
  checks++;
  if (fix_taken < 100) fail($sformatf("only %0d rebuilt headers taken", fix_taken));
endtask

// Each test runs in its own process, so Verilator emits it as a coroutine of its own.
task automatic run_test(string name);
  case (name)
    "arb_fix_in_order": fork test_in_order(); join
    "arb_fix_duplicate": fork test_duplicate(); join
    "arb_fix_beyond": fork test_beyond(); join
    "arb_fix_ready": fork test_ready(); join
    "arb_fix_race": fork test_race(); join
    "arb_fix_chan_reset": fork test_chan_reset(); join
    "arb_fix_quiesce": fork test_quiesce(); join
    "arb_fix_reset": fork test_reset(); join
    "arb_fix_random_1": fork test_random(6000, 0, 8); join
    "arb_fix_random_2": fork test_random(6000, 1, 12); join
    "arb_fix_random_3": fork test_random(6000, 1, 30); join
    default: fail($sformatf("unknown test %s", name));
  endcase
endtask
