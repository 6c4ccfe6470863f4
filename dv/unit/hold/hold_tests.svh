  // DIRECTED TESTS

  // Two held packets beyond a lost one, released in order after the gap release.
  task automatic test_gap_release();
    start_channel(1, 100);
    void'(copy(0, 1, 104, 2));
    void'(copy(1, 1, 102, 2));
    quiet();
    idle(500);
    quiet();
    expect_delivered(1, 106);
    checks++;
    if (gaps_seen != 1) fail($sformatf("%0d gap flags, expected 1", gaps_seen));
    if (released_events != 1) fail($sformatf("RANGES_RELEASED counted %0d, expected 1", released_events));
  endtask

  // A late copy on the other line fills the range, so no gap is released.
  task automatic test_fill();
    auto_release = 0;
    start_channel(2, 200);
    void'(copy(0, 2, 202, 2));
    void'(copy(0, 2, 204, 1));
    quiet();
    check_ranges(2);
    void'(copy(1, 2, 200, 2));
    quiet();
    check_ranges(2);
    expect_delivered(2, 205);
    checks++;
    if (gaps_seen != 0) fail("gap flag on a filled range");
  endtask

  // A held packet that fails its check frees its span, which joins the range below.
  task automatic test_bad_held();
    auto_release = 0;
    start_channel(3, 300);
    void'(copy(0, 3, 302, 1, 1));
    void'(copy(1, 3, 303, 2));
    quiet();
    check_ranges(3);
    auto_release = 50;
    for (int k = 0; k < 4; k++) if (slot_real[3*4+k]) slot_real_at[3*4+k] = cycle;
    quiet();
    idle(200);
    quiet();
    expect_delivered(3, 305);
  endtask

  // A packet held behind an open winner is offered with its own check open and released.
  task automatic test_open_check();
    auto_release = 0;
    start_channel(4, 400);
    void'(copy(0, 4, 400, 1, 0, -1, 4));
    void'(copy(1, 4, 401, 3, 0, -1, 40));
    quiet();
    expect_delivered(4, 404);
    checks++;
    if (released_packets != 1) fail($sformatf("%0d packets on the hold lane, expected 1", released_packets));

    // the same with a bad check on the released packet
    void'(copy(0, 4, 404, 1, 0, -1, 4));
    void'(copy(1, 4, 405, 2, 1, -1, 40));
    quiet();
    void'(copy(0, 4, 405, 2));
    quiet();
    expect_delivered(4, 407);
  endtask

  // A packet that needs a fifth range is parked and the gap unit is told. Once the release of
  // the oldest range has made room it is placed, and every packet is delivered. Nothing is
  // lost, so no drop is counted.
  task automatic test_five_ranges();
    auto_release = 0;
    force_release = 1;
    start_channel(5, 500);
    for (int k = 0; k < 4; k++) void'(copy(k, 5, 502 + 2 * k, 1));
    quiet();
    void'(copy(0, 5, 510, 1));
    quiet();
    check_ranges(5);
    checks++;
    if (forces != 1) fail($sformatf("%0d forced releases, expected 1", forces));
    if (drop_events != 0) fail($sformatf("%0d drop events, expected 0", drop_events));
    auto_release = 20;
    for (int k = 0; k < 4; k++) if (slot_real[5*4+k]) slot_real_at[5*4+k] = cycle;
    idle(400);
    quiet();
    expect_delivered(5, 511);
  endtask

  // A needs a fifth segment for 11, with 2 never sent. The force releases the range of 2,
  // 3 goes out with the gap flag, and 11 is placed once that segment has drained. B's copies
  // then fill every hole, so 4 to 12 follow in order with no other gap flag.
  task automatic test_fifth_park();
    int ch;
    ch = 12;
    auto_release = 0;
    force_release = 1;
    start_channel(ch, 2);
    for (int k = 0; k < 5; k++) begin
      void'(copy(0, ch, 3 + 2 * k, 1));
      idle(100);
    end
    quiet();
    checks++;
    if (forces != 1) fail($sformatf("%0d forced releases, expected 1", forces));
    if (gaps_seen != 1) fail($sformatf("%0d gap flags after the force, expected 1", gaps_seen));
    expect_delivered(ch, 4);
    for (int k = 0; k < 5; k++) void'(copy(1, ch, 4 + 2 * k, 1));
    quiet();
    expect_delivered(ch, 13);
    checks++;
    if (gaps_seen != 1) fail($sformatf("%0d gap flags, expected 1", gaps_seen));
    if (drop_events != 0) fail($sformatf("%0d drop events, expected 0", drop_events));
  endtask

  // A fills the four ranges with 3 to 9 and then 60 parked runs with 11 to 129, each behind a
  // hole of its own, while the gap unit releases nothing. A's 131 would be a sixty-first run
  // and is the one drop. B's 12 joins the runs of 11 and 13, so B's 131 is parked as the
  // sixtieth run. R then fills every hole, and every message up to 131 is delivered with no
  // gap flag.
  task automatic test_park_runs();
    int ch;
    int id;
    ch = 14;
    auto_release = 0;
    force_release = 0;
    start_channel(ch, 2);
    for (int k = 0; k < 4; k++) void'(copy(0, ch, 3 + 2 * k, 1));
    quiet();
    for (int k = 0; k < 60; k++) void'(copy(0, ch, 11 + 2 * k, 1));
    quiet();
    checks++;
    if (drop_events != 0) fail($sformatf("%0d drop events with 60 parked runs, expected 0", drop_events));

    id = copy(0, ch, 131, 1);
    pk[id].expect_drop = 1;
    quiet();
    checks++;
    if (drop_events != 1) fail($sformatf("%0d drop events for a sixty-first run, expected 1", drop_events));
    if (overflow_events != 0) fail($sformatf("HOLD_OVERFLOW counted %0d, expected 0", overflow_events));

    void'(copy(1, ch, 12, 1));
    quiet();
    void'(copy(1, ch, 131, 1));
    quiet();
    checks++;
    if (drop_events != 1) fail($sformatf("%0d drop events after the join, expected 1", drop_events));
    expect_delivered(ch, 2);

    for (int k = 0; k < 5; k++) void'(copy(2, ch, 2 + 2 * k, 1));
    for (int k = 0; k < 59; k++) void'(copy(2, ch, 14 + 2 * k, 1));
    quiet();
    expect_delivered(ch, 132);
    checks++;
    if (gaps_seen != 0) fail($sformatf("%0d gap flags, expected 0", gaps_seen));
    if (drop_events != 1) fail($sformatf("%0d drop events, expected 1", drop_events));
  endtask

  // The gap unit releases nothing on the force, as for a range that waits for FEC, so 11 stays
  // parked. 13 is parked as a second run behind a hole of its own, with no drop event. B's 4
  // joins two segments and 11 is placed, then 13 once the hole before it has a range. The
  // hole at 2, filled late by R, and B's copies end with every message delivered and no gap
  // flag, and B's 13 is a copy of held data.
  task automatic test_fifth_wait();
    int ch;
    int id;
    ch = 13;
    auto_release = 0;
    force_release = 0;
    start_channel(ch, 2);
    for (int k = 0; k < 5; k++) begin
      void'(copy(0, ch, 3 + 2 * k, 1));
      idle(60);
    end
    quiet();
    id = copy(0, ch, 13, 1);
    quiet();
    checks++;
    if (drop_events != 0) fail($sformatf("%0d drop events for the second parked packet, expected 0", drop_events));
    expect_delivered(ch, 2);
    void'(copy(1, ch, 4, 1));
    quiet();
    for (int k = 1; k < 5; k++) void'(copy(1, ch, 4 + 2 * k, 1));
    quiet();
    void'(copy(2, ch, 2, 1));
    quiet();
    expect_delivered(ch, 14);
    void'(copy(1, ch, 13, 1));
    quiet();
    expect_delivered(ch, 14);
    checks++;
    if (gaps_seen != 0) fail($sformatf("%0d gap flags, expected 0", gaps_seen));
    if (drop_events != 0) fail($sformatf("%0d drop events, expected 0", drop_events));
  endtask

  // A session switch drains an old packet held behind a hole. Its last hold lane beat is
  // held until the start offer transfers and taken wake_k cycles later, so the start offer is
  // answered HOLD and the wake of the lane count comes between the offer and its answer (0)
  // or with the answer (1). Hold must offer the start again.
  task automatic test_session_wake();
    int k;
    int sizes[6][4] = '{'{1, 2, 1, 2}, '{2, 1, 1, 2}, '{1, 1, 2, 2}, '{3, 1, 1, 1}, '{1, 2, 2, 1}, '{1, 3, 1, 1}};
    auto_release = 0;
    same_lane = 0;
    for (int n = 0; n < 6; n++) begin
      int ch;
      longint seq;
      int starts;
      ch = 40 + n;
      start_channel(ch, 3);
      void'(copy(0, ch, 3, 1));
      void'(copy(0, ch, 4, 1));
      void'(copy(0, ch, 6, 1, 0, -1, 4 + n));
      quiet();
      wake_ch = ch;
      wake_k = n % 2;
      if ($value$plusargs("wake_k=%d", k)) wake_k = k;
      wake_start_only = 1;
      wake_beat_at = -1;
      wake_armed_at = cycle;
      starts = session_starts;
      seq = 1;
      for (int k = 0; k < 4; k++) begin
        void'(copy(0, ch, seq, sizes[n][k], 0, -1, 3 + k + n, 1));
        seq += sizes[n][k];
      end
      quiet();
      idle(2000);
      quiet();
      checks++;
      if (session_starts != starts + 1 || draining[ch])
        fail($sformatf("ch %0d: new session not started (wake %0d cycles after the start offer)", ch, wake_k + 1));
      expect_delivered(ch, seq);
    end
    checks++;
    if (wake_syncs != 6) fail($sformatf("%0d start offers met the held beat, expected 6", wake_syncs));
  endtask

  // The same for a head offer answered HOLD: 5 and 6 are held behind a hole, the range is
  // released and 5 leaves on the hold lane, and the offer of 6 meets the lane count's wake.
  task automatic test_offer_wake();
    int k;
    auto_release = 200;
    same_lane = 0;
    for (int n = 0; n < 4; n++) begin
      int ch;
      ch = 50 + n;
      start_channel(ch, 3);
      wake_ch = ch;
      wake_k = n % 2;
      if ($value$plusargs("wake_k=%d", k)) wake_k = k;
      wake_good_only = 1;
      wake_beat_at = -1;
      wake_armed_at = cycle;
      void'(copy(0, ch, 3, 1));
      void'(copy(0, ch, 5, 1, 0, -1, 6));
      void'(copy(1, ch, 6, 1, 0, -1, 3));
      quiet();
      idle(2000);
      quiet();
      expect_delivered(ch, 7);
    end
    wake_good_only = 0;
    checks++;
    if (wake_syncs != 4) fail($sformatf("%0d offers met the held beat, expected 4", wake_syncs));
  endtask

  // A held copy offered from its source register is answered SHADOW while another line's
  // duplicate of the channel is decided within a few cycles of the offer, its decision naming
  // the pending winner. The shadow must be freed when the winner passes, so every page returns.
  // The copies of 5 are held behind 4 in the recovery lane, and the line that sends first
  // alternates, so either copy may be released first.
  task automatic test_shadow_offer_leak();
    auto_release = 0;
    same_lane = 0;
    winner_always = 1;
    for (int n = 0; n < 12; n++) begin
      int ch;
      int blocker;
      int r;
      ch = 20 + n;
      start_channel(ch, 4);
      blocker = copy(3, ch, 4, 1, 0, -1, 3);
      pk[blocker].admit_delay = 60;
      void'(copy(n < 6 ? 1 : 0, ch, 5, 1, 0, -1, 60));
      idle(6);
      void'(copy(n < 6 ? 0 : 1, ch, 5, 1, 0, -1, 60));
      while (!pw[ch] || pk[pw_id[ch]].s != 5) tick();
      offer_ch = ch;
      offer_delta = n % 6 - 2;
      offer_at = -1;
      offer_armed_at = cycle;
      offer_dec_id = -1;
      offer_waiting = 0;
      while (!offer_waiting && offer_ch >= 0) tick();
      r = copy(2, ch, 3, 2, 0, -1, 4);
      offer_dec_id = r;
      quiet();
      expect_delivered(ch, 6);
      checks++;
      if (hold_free_words !== 14'd8192)
        fail($sformatf("ch %0d: HOLD_FREE %0d, expected 8192 (offer %0d cycles after the duplicate's decision)",
                       ch, hold_free_words, n % 6 - 2));
    end
    winner_always = 0;
    checks++;
    if (offer_syncs != 12) fail($sformatf("%0d offers met the duplicate's decision, expected 12", offer_syncs));
  endtask

  // A bad winner with its shadow still arriving: the shadow is promoted and delivered.
  task automatic test_shadow_promote();
    auto_release = 0;
    start_channel(6, 600);
    void'(copy(0, 6, 600, 2, 1, -1, 6));
    void'(copy(1, 6, 600, 2, 0, -1, 40));
    void'(copy(0, 6, 602, 1));
    quiet();
    expect_delivered(6, 603);
    checks++;
    if (cancels != 1) fail($sformatf("%0d cancels, expected 1", cancels));
  endtask

  // A shadow whose check passed before its winner failed is kept and delivered.
  task automatic test_shadow_good_early();
    auto_release = 0;
    start_channel(6, 600);
    void'(copy(0, 6, 600, 2, 1, -1, 30));
    void'(copy(1, 6, 600, 2, 0, -1, 4));
    quiet();
    expect_delivered(6, 602);
  endtask

  // A direct packet diverted by its lane at message 2 is released from hold with skip 2.
  task automatic test_divert();
    auto_release = 0;
    start_channel(7, 700);
    void'(copy(0, 7, 700, 4, 0, 2));
    void'(copy(0, 7, 704, 2));
    quiet();
    expect_delivered(7, 706);
    checks++;
    if (released_packets < 1) fail("diverted packet not released on the hold lane");
  endtask

  // A channel reset frees every held packet of the channel and closes its ranges.
  task automatic test_chan_reset();
    auto_release = 0;
    start_channel(9, 900);
    void'(copy(0, 9, 903, 2));
    void'(copy(1, 9, 906, 2));
    quiet();
    check_ranges(9);
    chan_clear_next = 9;
    for (int i = 0; i < pk.size(); i++) if (pk[i].channel == 9) pk[i].live = 0;
    idle(2);
    start_channel(9, 2000);
    quiet();
    for (int k = 0; k < 4; k++)
      if (slot_used[9*4+k]) fail($sformatf("ch 9 slot %0d open after the channel reset", k));
    void'(copy(0, 9, 2000, 1));
    quiet();
    expect_delivered(9, 2001);
  endtask

  // A datapath clear with packets held, ranges open and a release on the hold lane, then a
  // packet whose first beat comes in the first cycle after the clear.
  task automatic test_clear();
    auto_release = 0;
    beat_ready_pct = 20;
    start_channel(10, 1000);
    start_channel(11, 1100);
    void'(copy(0, 10, 1003, 2));
    void'(copy(1, 10, 1000, 3, 0, -1, 60));
    void'(copy(2, 11, 1102, 1));
    void'(copy(3, 11, 1104, 2, 0, -1, 60));
    idle(120);
    datapath_clear(16);
    start_channel(10, 5000);
    start_channel(11, 5100);
    void'(copy(0, 10, 5000, 2));
    void'(copy(1, 11, 5102, 2));
    void'(copy(2, 11, 5100, 2));
    beat_ready_pct = 100;
    quiet();
    expect_delivered(10, 5002);
    expect_delivered(11, 5104);
  endtask

  // A head offered while the winner that covers it is open is answered SHADOW and stays
  // held. The winner fails, a late copy fills the hole below, and the head is delivered.
  task automatic test_shadow_head();
    auto_release = 0;
    start_channel(12, 1200);
    void'(copy(1, 12, 1202, 2, 0, -1, 4));
    quiet();
    check_ranges(12);
    void'(copy(0, 12, 1200, 4, 1, -1, 60));
    quiet();
    void'(copy(2, 12, 1200, 2));
    quiet();
    expect_delivered(12, 1204);
    checks++;
    if (cancels != 1) fail($sformatf("%0d cancels, expected 1", cancels));
    if (gaps_seen != 0) fail($sformatf("%0d gap flags, expected 0", gaps_seen));
  endtask

  // A packet that spans a whole segment merges with it, before and after the spanned packet,
  // and one packet spans two segments. Nothing is dropped or forced.
  task automatic test_span();
    auto_release = 0;
    start_channel(13, 1300);
    void'(copy(0, 13, 1304, 2));
    quiet();
    void'(copy(1, 13, 1303, 4));
    quiet();
    check_ranges(13);
    start_channel(14, 1400);
    void'(copy(0, 14, 1403, 4));
    quiet();
    void'(copy(1, 14, 1404, 2));
    quiet();
    check_ranges(14);
    start_channel(15, 1500);
    void'(copy(0, 15, 1504, 2));
    void'(copy(1, 15, 1508, 2));
    quiet();
    void'(copy(2, 15, 1503, 8));
    quiet();
    check_ranges(15);
    void'(copy(2, 13, 1300, 3));
    void'(copy(3, 14, 1400, 3));
    void'(copy(0, 15, 1500, 3));
    quiet();
    expect_delivered(13, 1307);
    expect_delivered(14, 1407);
    expect_delivered(15, 1511);
    checks++;
    if (forces != 0) fail($sformatf("%0d forced releases, expected 0", forces));
    if (overflow_events != 0) fail($sformatf("HOLD_OVERFLOW counted %0d, expected 0", overflow_events));
  endtask

  // Five good shadows of one open winner, more than the shadow table holds. The winner fails,
  // so all five are delivered. On a second channel the winner passes and all five are freed.
  task automatic test_shadow_full();
    auto_release = 0;
    for (int n = 0; n < 2; n++) begin
      int ch;
      longint e;
      ch = 16 + n;
      e = 1600 + 100 * n;
      start_channel(ch, e);
      void'(copy(0, ch, e, 10, n == 0, -1, 150));
      idle(6);
      for (int k = 0; k < 5; k++) void'(copy(1 + k % 3, ch, e + 2 * k, 2, 0, -1, 3));
      quiet();
      expect_delivered(ch, e + 10);
    end
    checks++;
    if (cancels != 1) fail($sformatf("%0d cancels, expected 1", cancels));
  endtask

  // A channel reset with a held packet whose check is still open, a good held packet and an
  // open range. Everything of the channel is freed, and the check that comes after the
  // reset changes nothing.
  task automatic test_chan_reset_open();
    auto_release = 0;
    start_channel(19, 1900);
    void'(copy(0, 19, 1903, 2));
    quiet();
    void'(copy(1, 19, 1906, 2, 0, -1, 80));
    idle(20);
    chan_clear_next = 19;
    for (int i = 0; i < pk.size(); i++) if (pk[i].channel == 19) pk[i].live = 0;
    idle(2);
    start_channel(19, 3000);
    quiet();
    for (int k = 0; k < 4; k++)
      if (slot_used[19*4+k]) fail($sformatf("ch 19 slot %0d open after the channel reset", k));
    check_busy();
    void'(copy(2, 19, 3002, 1));
    void'(copy(0, 19, 3000, 2));
    quiet();
    expect_delivered(19, 3003);
  endtask

  // A hardware reset with packets held, ranges open and a release on the hold lane, then
  // new packets from the first cycle after it.
  task automatic test_reset();
    auto_release = 0;
    beat_ready_pct = 20;
    start_channel(17, 1700);
    start_channel(18, 1800);
    void'(copy(0, 17, 1703, 2));
    void'(copy(1, 17, 1700, 3, 0, -1, 60));
    void'(copy(2, 18, 1802, 1));
    void'(copy(3, 18, 1804, 2, 0, -1, 60));
    idle(120);
    datapath_clear(5, 1);
    start_channel(17, 7000);
    start_channel(18, 7100);
    void'(copy(0, 17, 7000, 2));
    void'(copy(1, 18, 7102, 2));
    void'(copy(2, 18, 7100, 2));
    beat_ready_pct = 100;
    quiet();
    check_busy();
    expect_delivered(17, 7002);
    expect_delivered(18, 7104);
  endtask

  // A session switch with an old held packet beyond a range. The first good new-session
  // check commits the switch: the old range is released, the old packet delivered, then the
  // lowest new-session packet starts the session and the next follows. A late copy of the
  // old session is dropped.
  task automatic test_session_switch();
    auto_release = 0;
    start_channel(20, 2000);
    void'(copy(0, 20, 2000, 2));
    void'(copy(1, 20, 2004, 2));
    quiet();
    check_ranges(20);
    check_busy();
    void'(copy(2, 20, 4, 2, 0, -1, 0, 1));
    void'(copy(0, 20, 1, 3, 0, -1, 30, 1));
    quiet();
    void'(copy(1, 20, 2002, 2, 0, -1, 0, 0));
    quiet();
    expect_delivered(20, 6);
    checks++;
    if (session_starts != 1) fail($sformatf("%0d session starts, expected 1", session_starts));
    if (sess_cur[20] != 1) fail("ch 20 did not switch to session 1");
  endtask

  // A new-session packet that fails is forgotten. A packet of a third session while the next
  // one waits is dropped, and the waiting session then switches with no old packet held.
  task automatic test_session_fail();
    auto_release = 0;
    start_channel(22, 2200);
    void'(copy(0, 22, 2200, 1));
    quiet();
    void'(copy(1, 22, 10, 2, 1, -1, 0, 5));
    quiet();
    checks++;
    if (sess_wait[22] != -1 || sess_cur[22] != 0) fail("ch 22 kept a session whose packet failed");
    void'(copy(1, 22, 20, 2, 0, -1, 60, 6));
    idle(20);
    void'(copy(2, 22, 30, 2, 0, -1, 0, 7));
    quiet();
    expect_delivered(22, 22);
    checks++;
    if (sess_cur[22] != 6) fail("ch 22 did not switch to session 6");
  endtask

  // Four single-message packets of one channel, each placed in a segment of its own and in
  // several arrival orders. Every range event is checked as it comes, then the head range is
  // released one at a time and the packets must leave on the hold lane in sequence order.
  task automatic test_rank_order();
    int orders[4][4] = '{'{20, 16, 12, 8}, '{12, 20, 8, 16}, '{16, 8, 20, 12}, '{20, 12, 16, 8}};
    int ch;
    ch = 30;
    auto_release = 0;
    rng_watch = ch;
    foreach (orders[r]) begin
      longint base;
      int ids[4];
      base = 100 * r;
      start_channel(ch, base + 4);
      wake(ch);

      // placement
      foreach (orders[r][n]) begin
        void'(copy(0, ch, base + orders[r][n], 1));
        quiet();
        check_ranges(ch);
        check_slots(ch);
      end
      for (int n = 0; n < 4; n++) ids[n] = pk.size() - 4 + n;

      // releases, lowest segment first
      for (int k = 0; k < 4; k++) begin
        int lane_count;
        longint seq;
        lane_count = released_packets;
        seq = base + 8 + 4 * k;
        release_head(ch);
        quiet();
        check_ranges(ch);
        check_slots(ch);
        expect_delivered(ch, seq + 1);
        checks++;
        if (released_packets != lane_count + 1)
          fail($sformatf("ch %0d: %0d packets on the hold lane for range %0d, expected 1", ch,
                         released_packets - lane_count, k));
        foreach (ids[n])
          if (pk[ids[n]].live == (pk[ids[n]].s <= seq))
            fail($sformatf("ch %0d: packet at %0d %s after the release up to %0d", ch, pk[ids[n]].s,
                           pk[ids[n]].live ? "still held" : "already gone", seq));
      end
    end
    rng_watch = -1;
  endtask

  // Every open slot of the channel must hold a real range of the reference, each its own.
  function automatic void check_slots(int ch);
    longint firsts[$];
    longint ends[$];
    int used;
    ranges_of(ch, firsts, ends);
    used = 0;
    checks++;
    for (int k = 0; k < 4; k++) if (slot_used[ch*4+k]) used++;
    if (used != firsts.size())
      fail($sformatf("ch %0d: %0d slots open, reference has %0d ranges", ch, used, firsts.size()));
  endfunction

  // The gap unit's release of the range that starts at E.
  task automatic release_head(int ch);
    int slot;
    slot = -1;
    for (int k = 0; k < 4; k++)
      if (slot_real[ch*4+k] && slot_first[ch*4+k] == expect_seq[ch]) slot = k;
    if (slot < 0) begin
      fail($sformatf("ch %0d: no real range starts at E %0d", ch, expect_seq[ch]));
      return;
    end
    gap_rel_req = ch * 4 + slot;
    while (gap_rel_req >= 0) tick();
  endtask

  // A held packet at E is offered with its check open while its beats still arrive, and
  // the offer transfers two cycles before its bad check, so the DIRECT grant and arb_res
  // come in the same cycle. The hold lane must get the bad result. A copy fills its place.
  task automatic test_open_check_grant();
    int late_id;
    auto_release = 0;
    start_channel(26, 2600);
    void'(copy(0, 26, 2600, 2, 0, -1, 2));
    late_id = copy(1, 26, 2602, 2, 1, -1, 12);
    cand_wait_id = late_id;
    quiet_lines();
    checks++;
    if (cand_wait_id >= 0) begin
      fail("ch 26: the held packet was not offered before its check");
      cand_wait_id = -1;
    end
    quiet();
    void'(copy(2, 26, 2602, 2));
    quiet();
    expect_delivered(26, 2604);
    checks++;
    if (cancels != 1) fail($sformatf("%0d cancels, expected 1", cancels));
  endtask

  // Two direct packets of one line diverted back to back. The second is decided direct
  // after the first one's report and before its E write, so its lane diverts it whole from
  // its skip. Both leave on the hold lane in order. Then again with a bad follow packet.
  task automatic test_follow();
    int first_id;
    int second_id;
    auto_release = 0;
    write_delay = 30;
    start_channel(24, 2400);
    first_id = copy(0, 24, 2400, 4, 0, 2, 4);
    pk[first_id].admit_delay = 12;
    second_id = copy(0, 24, 2403, 3, 0, -1, 4);
    quiet();
    expect_delivered(24, 2406);
    checks++;
    if (!pk[second_id].follow || pk[second_id].skip != 1)
      fail($sformatf("ch 24: second packet not a follow diversion from skip 1 (follow %0d skip %0d)",
                     pk[second_id].follow, pk[second_id].skip));
    if (released_packets != 2)
      fail($sformatf("%0d packets on the hold lane, expected 2", released_packets));

    // The same with a bad check on the follow packet, which hold must free. A later copy on
    // another line fills its place.
    start_channel(25, 2500);
    first_id = copy(0, 25, 2500, 4, 0, 2, 4);
    pk[first_id].admit_delay = 12;
    second_id = copy(0, 25, 2503, 3, 1, -1, 4);
    quiet();
    checks++;
    if (!pk[second_id].follow) fail("ch 25: second packet not a follow diversion");
    void'(copy(1, 25, 2503, 3));
    quiet();
    expect_delivered(25, 2506);
    checks++;
    if (gaps_seen != 0) fail($sformatf("%0d gap flags, expected 0", gaps_seen));
    write_delay = 0;
  endtask

  // Every channel waits for a session switch at once. An old packet beyond a range keeps
  // each channel draining while the hold lane is stalled, and no new-session packet may be
  // lost before the lane runs again. Every fourth channel also gets a lower new-session
  // packet after the first one, which must start its session, and channel 5 gets 12 more.
  task automatic test_session_many();
    int ids[$];
    auto_release = 0;
    for (int c = 0; c < CH; c++) begin
      start_channel(c, 1000 * (c + 1));
      void'(copy(c % L, c, 1000 * (c + 1) + 2, 1, 0, -1, 3));
    end
    quiet();
    beat_ready_pct = 0;
    for (int c = 0; c < CH; c++) ids.push_back(copy((c + 1) % L, c, 5, 2, 0, -1, 3, 1));
    for (int c = 0; c < CH; c += 4) ids.push_back(copy((c + 2) % L, c, 3, 2, 0, -1, 3, 1));
    for (int k = 0; k < 12; k++) ids.push_back(copy(k % L, 5, 7 + 2 * k, 2, 0, -1, 3, 1));
    quiet_lines();
    idle(400);
    checks++;
    if (session_starts != 0) fail($sformatf("%0d sessions started with the hold lane stalled", session_starts));
    for (int c = 0; c < CH; c++)
      if (!draining[c]) fail($sformatf("ch %0d: switch not committed", c));
    foreach (ids[k])
      if (!pk[ids[k]].live) fail($sformatf("ch %0d: new-session packet freed while waiting", pk[ids[k]].channel));
    beat_ready_pct = 100;
    quiet(100000);
    for (int c = 0; c < CH; c++) expect_delivered(c, c == 5 ? 31 : 7);
    checks++;
    if (session_starts != CH) fail($sformatf("%0d session starts, expected %0d", session_starts, CH));
    if (overflow_events != 0) fail($sformatf("HOLD_OVERFLOW counted %0d, expected 0", overflow_events));
  endtask

  // A packet of a third session comes while the channel is still marked started from the
  // switch before, because a packet of that session has its check open. It must wait for
  // its own switch, which drains the session before it, and start it with the session flag.
  task automatic test_session_third();
    int late_id;
    int third_id;
    auto_release = 0;
    start_channel(23, 2300);
    void'(copy(0, 23, 2300, 1));
    quiet();
    void'(copy(0, 23, 10, 2, 0, -1, 3, 1));
    late_id = copy(1, 23, 12, 2, 0, -1, 120, 1);
    idle(60);
    checks++;
    if (session_starts != 1 || pk[late_id].checked)
      fail($sformatf("ch 23: %0d session starts with the later packet checked %0d, the case needs 1 and 0",
                     session_starts, pk[late_id].checked));
    third_id = copy(2, 23, 50, 2, 0, -1, 3, 2);
    quiet();
    checks++;
    if (pk[third_id].action != DIRECT && pk[third_id].live)
      fail("ch 23: third-session packet never started");
    if (session_starts != 2) fail($sformatf("%0d session starts, expected 2", session_starts));
    if (sess_cur[23] != 2) fail("ch 23 did not switch to session 2");
    expect_delivered(23, 52);
  endtask

  // The store fills with held packets of channel 40. The head packet of channel 41 then
  // finds no free page, is dropped and forces a release, and the next packet, which
  // overlaps it, is delivered from its own first sequence.
  task automatic test_store_drop();
    int head_id;
    int next_id;
    int limit;
    longint fill_seq;
    auto_release = 0;
    fill_seq = 40001;
    start_channel(40, 40000);
    start_channel(41, 41000);
    next_id = copy(2, 41, 41002, 4, 0, -1, 4);
    quiet();

    // fill, keeping every line's own packets storable
    for (int k = 0; hold_free_words >= 14'(8 * (24 + 16)) && k < 60; k++) begin
      for (int l = 0; l < L; l++) void'(copy(l, 40, fill_seq++, 1, 0, -1, 192));
      quiet_lines();
    end
    while (hold_free_words >= 14'(8 * 16)) begin
      void'(copy(0, 40, fill_seq++, 1, 0, -1, 192));
      quiet_lines();
    end
    while (hold_free_words > 14'(8 * 7)) begin
      void'(copy(0, 40, fill_seq++, 1, 0, -1, 4));
      quiet_lines();
    end
    idle(20);
    $display("store filled to %0d free words with %0d packets", hold_free_words, pk.size());
    checks++;
    if (overflow_events != 0 || forces != 0)
      fail($sformatf("filling the store dropped %0d packets and forced %0d releases", overflow_events, forces));

    // the head that cannot be stored
    head_id = copy(1, 41, 41001, 3, 0, -1, 192);
    pk[head_id].expect_drop = 1;
    limit = 0;
    while ((forces == 0 || line_q[1].size() > 0 || line_cur[1] >= 0) && limit < 5000) begin
      tick();
      limit++;
    end
    idle(50);
    checks++;
    if (overflow_events != 1) fail($sformatf("HOLD_OVERFLOW counted %0d, expected 1", overflow_events));
    if (forces != 1) fail($sformatf("%0d forced releases, expected 1", forces));
    check_ranges(41);
    release_head(41);
    quiet();
    expect_delivered(41, 41006);
    checks++;
    if (gaps_seen != 1) fail($sformatf("%0d gap flags, expected 1", gaps_seen));

    // drain the store
    release_head(40);
    quiet(200000);
    expect_delivered(40, fill_seq);
  endtask

  // ADMISSION QUEUE
  // Direct packets that wait for a late admission report fill their source's queue (4) and
  // register (1). A sixth direct decision of the source finds no ready handle and is lost,
  // counted HOLD_DROP by the arbiter, and the channel then sees a range over it.

  // Eight short direct packets back to back on line 0, reported 400 cycles late. The sixth
  // to eighth are lost. Copies on line 1 arrive while the lane is behind, are held, and fill
  // the hole once the reports come, so nothing is skipped.
  task automatic test_admit_queue();
    int ids[$];
    int copies[$];
    auto_release = 0;
    loss_check = 1;
    line_gap = 10;
    start_channel(32, 3200);
    for (int k = 0; k < 8; k++) begin
      ids.push_back(copy(0, 32, 3200 + 2 * k, 2, 0, -1, 3));
      pk[ids[k]].admit_delay = 400;
    end
    while (line_q[0].size() > 0 || line_cur[0] >= 0) tick();
    checks++;
    foreach (ids[k])
      if ((k < 5) != pk[ids[k]].kept)
        fail($sformatf("ch 32: direct packet %0d of the burst kept %0d, expected %0d", k, pk[ids[k]].kept,
                       k < 5));
    if (hold_drops != 3) fail($sformatf("%0d packets found no ready handle, expected 3", hold_drops));
    for (int k = 5; k < 8; k++) copies.push_back(copy(1, 32, 3200 + 2 * k, 2, 0, -1, 3));
    quiet();
    checks++;
    foreach (copies[k])
      if (pk[copies[k]].action != DIRECT || pk[copies[k]].was_direct)
        fail($sformatf("ch 32: copy of [%0d,%0d) was not held and released", pk[copies[k]].s,
                       pk[copies[k]].s + pk[copies[k]].c));
    expect_delivered(32, 3216);
    checks++;
    if (gaps_seen != 0) fail($sformatf("%0d gap flags, expected 0", gaps_seen));

    // Nothing refills the lost packets of channel 33. A later packet is held beyond the
    // range over them, which the gap model releases with one gap flag.
    auto_release = 100;
    start_channel(33, 3300);
    ids.delete();
    for (int k = 0; k < 7; k++) begin
      ids.push_back(copy(2, 33, 3300 + k, 1, 0, -1, 3));
      pk[ids[k]].admit_delay = 300;
    end
    quiet_lines();
    void'(copy(2, 33, 3307, 2, 0, -1, 3));
    quiet();
    idle(500);
    quiet();
    expect_delivered(33, 3309);
    checks++;
    if (hold_drops != 5) fail($sformatf("%0d packets found no ready handle, expected 5", hold_drops));
    if (gaps_seen != 1) fail($sformatf("%0d gap flags, expected 1", gaps_seen));
    if (skipped_messages != 2) fail($sformatf("%0d messages skipped, expected 2", skipped_messages));
  endtask

  // Every line at once, each with a burst of its own channel, late reports of several
  // lengths, a diversion inside the queue (later packets of its channel follow it) and a bad
  // check on a queued packet. The lost packets are sent again later.
  task automatic test_admit_lines();
    int lost[$];
    auto_release = 0;
    loss_check = 1;
    line_gap = 10;
    for (int l = 0; l < L; l++) start_channel(34 + l, 3400 + 100 * l);
    for (int k = 0; k < 9; k++)
      for (int l = 0; l < L; l++) begin
        int id;
        int ch;
        ch = 34 + l;
        id = copy(l, ch, 3400 + 100 * l + 2 * k, 2, (l == 1 && k == 2), (l == 2 && k == 1) ? 1 : -1, 3);
        pk[id].admit_delay = 150 + 60 * l;
      end
    quiet_lines();
    quiet();
    checks++;
    if (hold_drops == 0) fail("no direct packet found the queue full");
    foreach (pk[i])
      if (pk[i].channel >= 34 && pk[i].channel < 34 + L && !pk[i].kept) lost.push_back(i);
    $display("%0d direct packets lost for want of a handle, %0d to send again", hold_drops, lost.size());
    foreach (lost[k])
      void'(copy((pk[lost[k]].line + 1) % L, pk[lost[k]].channel, pk[lost[k]].s, pk[lost[k]].c, 0, -1, 3));
    quiet();

    // the bad packet of line 1
    void'(copy(3, 35, 3504, 2, 0, -1, 3));
    quiet();
    for (int l = 0; l < L; l++) expect_delivered(34 + l, 3400 + 100 * l + 18);
    checks++;
    if (gaps_seen != 0) fail($sformatf("%0d gap flags, expected 0", gaps_seen));
  endtask

  // SPAN FORCE
  // A held packet placed with its end a quarter of the sequence space or more ahead of E
  // forces a release of the oldest real range, so a short sequence field never aliases.
  // The channel's field wraps 20 messages above the first E.
  task automatic test_span_force(int w);
    int ch;
    longint quarter;
    longint e0;
    longint e1;
    longint e2;
    int far_id;
    int open_id;
    ch = 40 + w;
    quarter = longint'(64'd1 << (8 * w - 2));
    auto_release = 0;
    force_release = 1;
    span_check = 1;
    loss_check = 1;
    rng_watch = ch;
    seq_w[ch] = w;
    // An 8-byte reference would pass 2^63 after three quarters, so it starts below zero.
    e0 = (w == 8) ? -quarter - 1000 : 1000;
    seq_base[ch] = -20 - e0;
    start_channel(ch, e0);

    // one below the threshold
    void'(copy(0, ch, e0 + quarter - 2, 1, 0, -1, 3));
    quiet();
    check_ranges(ch);
    checks++;
    if (forces_seen[ch] != 0) fail($sformatf("ch %0d: force with the end one below a quarter ahead", ch));

    // exactly at the threshold, joined to the packet above
    void'(copy(1, ch, e0 + quarter - 1, 1, 0, -1, 3));
    quiet();
    idle(50);
    quiet();
    checks++;
    if (forces_seen[ch] != 1 || force_due[ch] != 1)
      fail($sformatf("ch %0d: %0d forces, %0d expected, after an end exactly a quarter ahead", ch,
                     forces_seen[ch], force_due[ch]));
    expect_delivered(ch, e0 + quarter);
    check_ranges(ch);

    // The younger of two ranges is the head, so the force releases the range above it and,
    // with it, the head.
    e1 = e0 + quarter;
    void'(copy(0, ch, e1 + 20, 2, 0, -1, 3));
    quiet();
    void'(copy(1, ch, e1 + 10, 2, 0, -1, 3));
    quiet();
    check_ranges(ch);
    void'(copy(2, ch, e1 + quarter - 1, 1, 0, -1, 3));
    quiet();
    idle(50);
    quiet();
    checks++;
    if (forces_seen[ch] != 2 || force_due[ch] != 2)
      fail($sformatf("ch %0d: %0d forces, %0d expected, after a far packet above two ranges", ch,
                     forces_seen[ch], force_due[ch]));
    expect_delivered(ch, e1 + 22);
    check_ranges(ch);

    // each further far placement forces again, one range at a time
    e2 = e1 + 22;
    void'(copy(3, ch, e2 + quarter + 4, 1, 0, -1, 3));
    quiet();
    idle(50);
    quiet();
    checks++;
    if (forces_seen[ch] != 3 || force_due[ch] != 3)
      fail($sformatf("ch %0d: %0d forces, %0d expected, after a second far packet", ch, forces_seen[ch],
                     force_due[ch]));
    expect_delivered(ch, e1 + quarter);
    release_head(ch);
    quiet();
    expect_delivered(ch, e2 + quarter + 5);

    // A far packet placed while the packet that bounds the head range still arrives. Hold
    // does not place a packet before its check, so the range runs to the far packet.
    e2 = e2 + quarter + 5;
    rebase(ch, e2 - 1000);
    e2 = 1000;
    open_id = copy(1, ch, e2 + 5, 2, 0, -1, 60);
    idle(30);
    far_id = copy(0, ch, e2 + quarter + 1, 1, 0, -1, 3);
    quiet();
    idle(50);
    quiet();
    checks++;
    if (forces_seen[ch] != 4 || force_due[ch] != 4)
      fail($sformatf("ch %0d: %0d forces, %0d expected, with the head range bounded by an open check",
                     ch, forces_seen[ch], force_due[ch]));
    if (pk[open_id].checked_at < pk[far_id].checked_at)
      fail($sformatf("ch %0d: the bounding packet passed its check before the far packet", ch));
    expect_delivered(ch, e2 + quarter + 2);
    check_ranges(ch);

    // A far packet that opens the channel's only range. The force must follow that range's
    // HFH_RNG_REAL, or the gap unit finds no range to release.
    rebase(ch, e2 + quarter + 2 - 1000);
    e2 = 1000;
    void'(copy(2, ch, e2 + quarter, 1, 0, -1, 3));
    quiet();
    idle(50);
    quiet();
    checks++;
    if (forces_seen[ch] != 5 || force_due[ch] != 5)
      fail($sformatf("ch %0d: %0d forces, %0d expected, after a far packet alone", ch, forces_seen[ch],
                     force_due[ch]));
    expect_delivered(ch, e2 + quarter + 1);
    rng_watch = -1;
  endtask

  // RANDOM
  // Two or three lines carry the same feed of several channels with losses and bad checks.
  task automatic random_feed(int channels, int packets, int lose_pct, int bad_pct, int lines,
                             int divert_pct = 0, int admit_late = 0, int release_after = 0);
    longint next_seq[CH];
    for (int c = 0; c < channels; c++) begin
      start_channel(c, 1000 * (c + 1));
      next_seq[c] = 1000 * (c + 1);
    end
    auto_release = (release_after > 0) ? release_after : 400 + urand(400);
    for (int n = 0; n < packets; n++) begin
      int c;
      int cnt;
      c = urand(channels);
      cnt = 1 + urand(3);
      for (int l = 0; l < lines; l++) begin
        if (urand(100) >= lose_pct) begin
          int id;
          id = copy(l, c, next_seq[c], cnt, urand(100) < bad_pct,
                    urand(100) < divert_pct ? int'(urand(cnt)) : -1, admit_late > 0 ? 3 : 0);
          if (admit_late > 0) pk[id].admit_delay = 3 + int'(urand(admit_late));
        end
      end
      next_seq[c] += cnt;
      if (n % 8 == 7) begin
        int limit;
        limit = 0;
        while (line_q[0].size() > 4 && limit < 5000) begin
          tick();
          limit++;
        end
      end
    end
    quiet(200000);
    idle(auto_release + 1100);
    quiet(200000);
    for (int c = 0; c < channels; c++) begin
      check_ranges(c);
      checks++;
      if (sink_next[c] > next_seq[c]) fail($sformatf("ch %0d delivered past the feed", c));
    end
  endtask

  // A first packet fails with two shadows, one passed and one open. E stays at the packet end,
  // so hold keeps both at or behind E with no range and offers the lower one first, which is
  // granted with the session flag once its check passes. The other is then a duplicate, and a
  // packet held beyond them follows.
  task automatic test_first_promote();
    auto_release = 0;
    start_channel(8, 800);
    first_next[8] = 1;
    void'(copy(0, 8, 800, 4, 1, -1, 8));
    void'(copy(1, 8, 801, 3, 0, -1, 3));
    void'(copy(2, 8, 800, 4, 0, -1, 20));
    void'(copy(0, 8, 804, 2));
    quiet();
    check_ranges(8);
    expect_delivered(8, 806);
    checks++;
    if (cancels != 1) fail($sformatf("%0d cancels, expected 1", cancels));
    if (promo_grants != 1) fail($sformatf("%0d promotion grants, expected 1", promo_grants));
    if (gaps_seen != 0) fail("gap flag during a promotion");

    // the same with one shadow, which is granted from behind E without a range release
    start_channel(9, 900);
    first_next[9] = 1;
    void'(copy(0, 9, 900, 3, 1, -1, 8));
    void'(copy(1, 9, 901, 2, 0, -1, 3));
    quiet();
    check_ranges(9);
    expect_delivered(9, 903);
    checks++;
    if (promo_grants != 2) fail($sformatf("%0d promotion grants, expected 2", promo_grants));
  endtask

  // A copy of the span of a heartbeat that moved E is held behind E. Hold offers it, the arbiter
  // answers HOLD until the heartbeat's check wakes the channel, and then DIRECT after a bad
  // check (E back) or DISCARD after a good one.
  task automatic test_beat_copy();
    int id;
    auto_release = 0;
    start_channel(10, 1000);
    void'(copy(0, 10, 1000, 2));
    quiet();
    beat_move(10, 1010);
    void'(copy(1, 10, 1002, 3));
    quiet();
    check_ranges(10);
    expect_delivered(10, 1002);
    beat_check(10, 1);
    quiet();
    expect_delivered(10, 1005);

    beat_move(10, 1020);
    id = copy(1, 10, 1005, 4);
    quiet();
    check_ranges(10);
    beat_check(10, 0);
    quiet();
    expect_delivered(10, 1005);
    checks++;
    if (pk[id].live) fail("copy of a passed heartbeat's span still kept");
    if (gaps_seen != 0) fail("gap flag without a delivery after the heartbeat");
    void'(copy(0, 10, 1020, 1));
    quiet();
    expect_delivered(10, 1021);
    if (gaps_seen != 1) fail($sformatf("%0d gap flags, expected 1 after the heartbeat", gaps_seen));
  endtask

  // STORE FULL
  // Fills the store with held packets of channel ch beyond E until no line can store a
  // packet: six-page packets while there is room, one-page packets down to the six spare
  // pages of the writers, and then one page on each line, which takes that line's spare.
  // Every later line packet fails its store write at its first word.
  task automatic fill_store(int ch, ref longint fill_seq);
    bit [13:0] start_words;
    int probe;
    for (int k = 0; hold_free_words >= 14'(8 * (24 + 16)) && k < 60; k++) begin
      for (int l = 0; l < L; l++) void'(copy(l, ch, fill_seq++, 1, 0, -1, 192));
      quiet_lines();
    end
    while (hold_free_words >= 14'(8 * 12)) begin
      void'(copy(0, ch, fill_seq++, 1, 0, -1, 192));
      quiet_lines();
    end
    while (hold_free_words > 14'(8 * 6)) begin
      void'(copy(0, ch, fill_seq++, 1, 0, -1, 32));
      quiet_lines();
    end
    idle(20);
    checks++;
    if (hold_free_words !== 14'(8 * 6))
      fail($sformatf("store filled to %0d free words, the test needs 48 (six spare pages)", hold_free_words));
    for (int l = 1; l <= L; l++) begin
      start_words = hold_free_words;
      void'(copy(l % L, ch, fill_seq++, 1, 0, -1, 32));
      quiet_lines();
      idle(20);
      checks++;
      if (hold_free_words !== start_words - 14'd8)
        fail($sformatf("one page on line %0d took %0d free words, expected 8", l % L, start_words - hold_free_words));
    end
    checks++;
    if (overflow_events != 0)
      fail($sformatf("filling the store dropped %0d packets", overflow_events));

    // A probe above the filled run must find no page. It is dropped and bounds nothing.
    probe = copy(0, ch, fill_seq, 1, 0, -1, 4);
    pk[probe].expect_drop = 1;
    quiet_lines();
    idle(20);
    checks++;
    if (overflow_events != 1)
      fail($sformatf("a probe packet counted %0d HOLD_OVERFLOW with the store full, expected 1", overflow_events));
    $display("store filled to %0d free words with %0d packets", hold_free_words, pk.size());
  endtask

  // SHADOWS THE STORE CANNOT KEEP
  // With no page left for any line, every shadow is lost and hold must report it once on
  // hold_shadow_lost, before its winner resolves, and keep its handle until its own check.
  task automatic test_shadow_lost();
    longint fill_seq;
    int w;
    int s[$];
    int n;
    int ch;
    auto_release = 0;
    start_channel(40, 40000);
    fill_seq = 40001;
    fill_store(40, fill_seq);
    store_exhausted = 1;

    // A first packet fails and its only shadow was reported lost, so the channel has no
    // state and its next packet is a first packet from its own first message.
    ch = 41;
    start_channel(ch, 41000);
    first_next[ch] = 1;
    w = copy(0, ch, 41000, 4, 1, -1, 40);
    s.push_back(copy(1, ch, 41000, 4, 0, -1, 4));
    quiet();
    checks++;
    if (pk[s[0]].lost_reports != 1 || !nostate[ch] || promo[ch])
      fail($sformatf("ch %0d: lost shadow reported %0d times, no state %0d, promotion %0d (expected 1, 1, 0)",
                     ch, pk[s[0]].lost_reports, nostate[ch], promo[ch]));
    n = copy(2, ch, 41002, 3, 0, -1, 4);
    quiet();
    checks++;
    if (pk[n].action != DIRECT || !pk[n].was_direct)
      fail($sformatf("ch %0d: packet after the failed first packet not delivered direct", ch));
    expect_delivered(ch, 41005);

    // Three lost shadows of one failed first packet, whose store reports can meet.
    ch = 42;
    s.delete();
    start_channel(ch, 42000);
    first_next[ch] = 1;
    w = copy(0, ch, 42000, 4, 1, -1, 40);
    for (int l = 1; l < L; l++) s.push_back(copy(l, ch, 42000, 4, 0, -1, 5));
    quiet();
    checks++;
    foreach (s[k])
      if (pk[s[k]].lost_reports != 1)
        fail($sformatf("ch %0d: shadow on line %0d reported lost %0d times, expected 1", ch, pk[s[k]].line,
                       pk[s[k]].lost_reports));
    if (!nostate[ch]) fail($sformatf("ch %0d: channel kept its state with every shadow lost", ch));
    void'(copy(3, ch, 42001, 3, 0, -1, 4));
    quiet();
    expect_delivered(ch, 42004);

    // An ordinary winner that passes after its shadow was reported, one that fails (E goes
    // back and a later copy fills the span), and a shadow with its own bad check, which
    // may be reported only before that check.
    for (int k = 0; k < 3; k++) begin
      ch = 43 + k;
      s.delete();
      start_channel(ch, 1000 * ch);
      w = copy(0, ch, 1000 * ch, 4, k == 1, -1, 40);
      s.push_back(copy(1, ch, 1000 * ch, 4, k == 2, -1, 4));
      quiet();
      checks++;
      if (k < 2 && pk[s[0]].lost_reports != 1)
        fail($sformatf("ch %0d: lost shadow reported %0d times, expected 1", ch, pk[s[0]].lost_reports));
      if (k == 1) begin
        void'(copy(2, ch, 1000 * ch, 4, 0, -1, 4));
        quiet();
      end
      expect_delivered(ch, 1000 * ch + 4);
    end

    // The winner passes while the shadow still arrives, so no report may follow.
    ch = 46;
    start_channel(ch, 46000);
    w = copy(0, ch, 46000, 4, 0, -1, 6);
    n = copy(1, ch, 46000, 4, 0, -1, 30);
    quiet();
    checks++;
    if (pk[n].lost_reports != 0) fail($sformatf("ch %0d: shadow freed by its winner's good check was reported", ch));
    expect_delivered(ch, 46004);

    // A first packet fails while its shadow still arrives. The shadow is promoted and then
    // reported lost, which ends the promotion with no state.
    ch = 47;
    start_channel(ch, 47000);
    first_next[ch] = 1;
    w = copy(0, ch, 47000, 4, 1, -1, 6);
    n = copy(1, ch, 47000, 4, 0, -1, 30);
    quiet();
    checks++;
    if (pk[n].lost_reports != 1)
      fail($sformatf("ch %0d: promoted shadow that found no page reported %0d times, expected 1", ch,
                     pk[n].lost_reports));
    void'(copy(2, ch, 47001, 3, 0, -1, 4));
    quiet();
    expect_delivered(ch, 47004);
    checks++;
    if (promo_grants != 0) fail($sformatf("%0d promotion grants with every shadow lost", promo_grants));
    if (gaps_seen != 0) fail($sformatf("%0d gap flags, expected 0", gaps_seen));

    // drain the store
    store_exhausted = 0;
    release_head(40);
    quiet(200000);
    expect_delivered(40, fill_seq);
    $display("%0d shadow lost reports", lost_reports);
  endtask

  // PROMOTION ORDER
  // A first packet [1,9) fails while its B copy still arrives and A's seq 9 is held at E.
  // The failed packet's admission report wakes the channel k cycles after the B copy's
  // good check (k from -8 to 7), so a wake-up can be in the placement pipeline when that
  // check comes. Hold must offer the B copy before seq 9.
  task automatic test_promote_wake();
    auto_release = 0;
    for (int k = -8; k < 8; k++) begin
      int ch;
      int w;
      int s;
      int beats;
      ch = 38 + k;
      beats = 40;
      start_channel(ch, 1);
      first_next[ch] = 1;
      w = copy(0, ch, 1, 8, 1, -1, 20);
      s = copy(1, ch, 1, 8, 0, -1, beats);

      // Both start together, so the copy's check comes 2 * beats - 2 cycles after the
      // failed packet's decision.
      pk[w].admit_delay = 2 * beats - 2 + k;
      void'(copy(2, ch, 9, 1, 0, -1, 3));
      quiet();
      checks++;
      if (pk[w].decided_at != pk[s].decided_at || pk[s].checked_at - pk[w].decided_at != 2 * beats - 2)
        fail($sformatf("ch %0d: the copy's check came %0d cycles after the failed packet's decision, the case needs %0d",
                       ch, pk[s].checked_at - pk[w].decided_at, 2 * beats - 2));
      expect_delivered(ch, 10);
      checks++;
      if (promo_granted_id[ch] != s)
        fail($sformatf("ch %0d: promotion granted %s, not the B copy (lane report %0d cycles after its check)",
                       ch, promo_granted_id[ch] < 0 ? "nothing" :
                       $sformatf("[%0d,%0d)", pk[promo_granted_id[ch]].s,
                                 pk[promo_granted_id[ch]].s + pk[promo_granted_id[ch]].c), k));
    end
    checks++;
    if (gaps_seen != 0) fail($sformatf("%0d gap flags, expected 0", gaps_seen));
  endtask

  // A first packet fails with no shadow while its cancel waits in lane A, so B's later copy
  // is held as the first packet of a promotion. A higher packet from R is placed first and
  // offered again when the lane count drops, which is swept around the copy's good check
  // (152 cycles after the failed packet's decision). The copy must still be granted first.
  task automatic test_first_held_wake();
    auto_release = 0;
    for (int k = -8; k < 8; k++) begin
      int ch;
      int w;
      int b;
      ch = 38 + k;
      start_channel(ch, 1);
      start_channel(ch + 16, 1);
      first_next[ch] = 1;
      w = copy(0, ch, 1, 8, 1, -1, 20);
      void'(copy(1, ch + 16, 1, 1, 0, -1, 30));
      b = copy(1, ch, 1, 8, 0, -1, 40);
      void'(copy(2, ch + 16, 2, 1, 0, -1, 40));
      void'(copy(2, ch, 9, 1, 0, -1, 3));
      pk[w].admit_delay = 152 + k;
      quiet();
      checks++;
      if (!pk[b].former_shadow) fail($sformatf("ch %0d: B's copy was not held as a first packet", ch));
      expect_delivered(ch, 10);
      expect_delivered(ch + 16, 3);
      checks++;
      if (promo_granted_id[ch] != b)
        fail($sformatf("ch %0d: promotion granted %s, not the held first packet (lane report %0d)",
                       ch, promo_granted_id[ch] < 0 ? "nothing" :
                       $sformatf("[%0d,%0d)", pk[promo_granted_id[ch]].s,
                                 pk[promo_granted_id[ch]].s + pk[promo_granted_id[ch]].c), k));
    end
    checks++;
    if (gaps_seen != 0) fail($sformatf("%0d gap flags, expected 0", gaps_seen));
  endtask

  // A first packet fails while its channel holds four runs beyond E, and on two channels a
  // fifth run that is parked. Its shadow passed before (kept in the shadow table) or still
  // arrives. The promoted shadow lies behind E and must be kept and granted first. Copies
  // then fill the holes, with no gap flag. Beside a parked run hold may drop the highest
  // run to make room, so 9 is sent again there.
  task automatic test_promote_fifth();
    auto_release = 0;
    force_release = 0;
    for (int v = 0; v < 4; v++) begin
      int ch;
      int s;
      bit open;
      bit parked;
      ch = 24 + v;
      open = v % 2;
      parked = v / 2;
      start_channel(ch, 1);
      first_next[ch] = 1;
      void'(copy(0, ch, 1, 1, 1, -1, 100));
      s = copy(1, ch, 1, 1, 0, -1, open ? 150 : 3);
      void'(copy(2, ch, 3, 1, 0, -1, 3));
      void'(copy(3, ch, 5, 1, 0, -1, 3));
      void'(copy(2, ch, 7, 1, 0, -1, 3));
      void'(copy(3, ch, 9, 1, 0, -1, 3));
      if (parked) void'(copy(2, ch, 11, 1, 0, -1, 3));
      quiet();
      checks++;
      if (promo_granted_id[ch] != s)
        fail($sformatf("ch %0d: promoted shadow not granted first (shadow %s, %s parked run)", ch,
                       open ? "open" : "passed", parked ? "with a" : "no"));
      expect_delivered(ch, 2);
      for (int k = 0; k < 4 + parked; k++) void'(copy(k % 2, ch, 2 + 2 * k, 1, 0, -1, 3));
      if (parked) void'(copy(2, ch, 9, 1, 0, -1, 3));
      quiet();
      expect_delivered(ch, parked ? 12 : 10);
    end
    checks++;
    if (gaps_seen != 0) fail($sformatf("%0d gap flags, expected 0", gaps_seen));
    if (promo_grants != 4) fail($sformatf("%0d promotion grants, expected 4", promo_grants));
    $display("%0d drop events", drop_events);
  endtask

  task automatic run_test(string name);
    case (name)
      "hold_gap_release": test_gap_release();
      "hold_first_promote": test_first_promote();
      "hold_shadow_lost": test_shadow_lost();
      "hold_promote_wake": test_promote_wake();
      "hold_promote_wake_stall": begin
        // The arbiter takes no candidate in cycles with line events, so an offer can wait on
        // the port while a former shadow's check comes.
        cand_ready_pct = 50;
        test_promote_wake();
      end
      "hold_promote_fifth": test_promote_fifth();
      "hold_first_held_wake": test_first_held_wake();
      "hold_beat_copy": test_beat_copy();
      "hold_fill": test_fill();
      "hold_bad_held": test_bad_held();
      "hold_open_check": test_open_check();
      "hold_five_ranges": test_five_ranges();
      "hold_fifth_park": test_fifth_park();
      "hold_fifth_wait": test_fifth_wait();
      "hold_park_runs": test_park_runs();
      "hold_session_wake": test_session_wake();
      "hold_offer_wake": test_offer_wake();
      "hold_shadow_offer_leak": test_shadow_offer_leak();
      "hold_shadow_promote": test_shadow_promote();
      "hold_shadow_good_early": test_shadow_good_early();
      "hold_divert": test_divert();
      "hold_chan_reset": test_chan_reset();
      "hold_clear": test_clear();
      "hold_shadow_head": test_shadow_head();
      "hold_span": test_span();
      "hold_shadow_full": test_shadow_full();
      "hold_chan_reset_open": test_chan_reset_open();
      "hold_reset": test_reset();
      "hold_session_switch": test_session_switch();
      "hold_session_fail": test_session_fail();
      "hold_rank_order": test_rank_order();
      "hold_follow": test_follow();
      "hold_open_check_grant": test_open_check_grant();
      "hold_session_many": test_session_many();
      "hold_session_third": test_session_third();
      "hold_store_drop": test_store_drop();
      "hold_admit_queue": test_admit_queue();
      "hold_admit_lines": test_admit_lines();
      "hold_span_force_1": test_span_force(1);
      "hold_span_force_2": test_span_force(2);
      "hold_span_force_8": test_span_force(8);
      "hold_random_1": random_feed(8, 300, 15, 5, 2);
      "hold_random_2": begin
        beat_ready_pct = 40;
        cand_ready_pct = 50;
        random_feed(16, 400, 20, 5, 3);
      end
      "hold_admit_random", "hold_admit_random_8": begin
        loss_check = 1;
        line_gap = 10;
        beat_ready_pct = 70;
        random_feed(6, 500, 10, 5, 3, 10, 400);
        checks++;
        if (hold_drops == 0) fail("no direct packet found the queue full");
        $display("%0d packets found no ready handle, %0d messages skipped", hold_drops, skipped_messages);
      end
      "hold_span_random": begin
        // One-byte sequences held long enough to reach a quarter of the space
        loss_check = 1;
        force_release = 1;
        segment_limit = 1;
        for (int c = 0; c < 4; c++) begin
          seq_w[c] = 1;
          seq_base[c] = 200 * c;
        end
        random_feed(4, 700, 25, 5, 2, 0, 0, 6000);
        checks++;
        if (forces == 0) fail("no far placement forced a release");
        for (int c = 0; c < 4; c++)
          $display("ch %0d: %0d forces seen, %0d expected from the placements", c, forces_seen[c],
                   force_due[c]);
      end
      "hold_random_follow": begin
        if (!$value$plusargs("write_delay=%d", write_delay)) write_delay = 40;
        beat_ready_pct = 60;
        random_feed(4, 400, 10, 5, 2, 30);
      end
      default: fail($sformatf("unknown test %s", name));
    endcase
  endtask
