  // DIRECTED TESTS

  task automatic test_skew_request();
    longint t;
    set_timers(300, 20000, 100000, 3, 1000, 100000);
    csr_chan_prof[7*3+:3] = 3'd1;
    csr_chan_prof[9*3+:3] = 3'd0;
    t = cycle + 1;
    open_real(5, 2, 100, 110);
    open_real(7, 0, 250, 4);  // wraps at one byte
    open_real(9, 3, 0, 100000);  // cut to 65,535
    wait_events();
    settle();
    expect_outcome(5, 2, 3, HFH_REL_RETRIES);
    expect_outcome(7, 0, 3, HFH_REL_RETRIES);
    expect_outcome(9, 3, 3, HFH_REL_RETRIES);
    expect_window("first request of ch 5 slot 2", sl[idx(5, 2)].t_first_req, t + 1 + 300,
                  t + 1 + 300 + SCAN_LATE + REQ_RISE);
  endtask

  task automatic test_retry_zero();
    longint t;
    set_timers(400, 20000, 100000, 0, 1000, 100000);
    open_real(3, 1, 10, 20);
    t = cycle + 1;
    wait_events();
    settle();
    expect_outcome(3, 1, 0, HFH_REL_RETRIES);
    expect_window("release of ch 3 slot 1", sl[idx(3, 1)].t_rel, t + 400, t + 400 + SCAN_LATE + REL_RISE + 2);
  endtask

  task automatic test_fec_wait();
    longint t;
    set_timers(256, 3000, 100000, 1, 5000, 100000);
    csr_chan_fec[2] = 1;
    csr_chan_fec[3] = 1;
    set_busy(2, 1);
    set_busy(4, 1);
    idle(10);
    t = cycle + 1;
    open_real(2, 0, 1000, 1001);
    open_real(3, 0, 1000, 1001);
    open_real(4, 0, 1000, 1001);
    wait_events();
    settle();
    expect_outcome(2, 0, 1, HFH_REL_RETRIES);
    expect_outcome(3, 0, 1, HFH_REL_RETRIES);
    expect_outcome(4, 0, 1, HFH_REL_RETRIES);
    expect_window("first request of FEC-waiting ch 2", sl[idx(2, 0)].t_first_req, t + 256 + 3000,
                  t + 10 + 256 + 3000 + 2 * SCAN_LATE + REQ_RISE);
    expect_window("first request of idle FEC ch 3", sl[idx(3, 0)].t_first_req, t + 256,
                  t + 10 + 256 + SCAN_LATE + REQ_RISE);
    expect_window("first request of busy non-FEC ch 4", sl[idx(4, 0)].t_first_req, t + 256,
                  t + 10 + 256 + SCAN_LATE + REQ_RISE);
  endtask

  task automatic test_fec_fail();
    longint tf;
    longint t2;
    set_timers(150, 50000, 200000, 2, 3000, 200000);
    csr_chan_fec[2] = 1;
    set_busy(2, 1);
    idle(10);
    open_real(2, 0, 100, 110);
    wait_events();
    idle(1500);

    // declared and waiting, then a failure, and a range still in skew
    open_real(2, 1, 200, 210);
    wait_events();
    idle(200);
    tf = cycle + 1;
    fec_failure(2);
    idle(2);
    settle();
    expect_outcome(2, 0, 2, HFH_REL_RETRIES);
    expect_outcome(2, 1, 2, HFH_REL_RETRIES);
    expect_window("request after FEC failure, declared range", sl[idx(2, 0)].t_first_req, tf,
                  tf + SCAN_LATE + REQ_RISE);
    expect_window("request after FEC failure, range in skew", sl[idx(2, 1)].t_first_req, tf,
                  tf + 2 * 256 + REQ_RISE + 8);

    // the failure no longer applies to a range that becomes real later
    hold_auto_close = 1;
    t2 = cycle + 1;
    open_real(2, 2, 300, 310);
    wait_events();
    settle();
    expect_outcome(2, 2, 2, HFH_REL_RETRIES);
    expect_window("request of a range made real after the failure", sl[idx(2, 2)].t_first_req,
                  t2 + 150 + 50000, t2 + 150 + 50000 + 2 * SCAN_LATE + REQ_RISE + 2);
  endtask

  // A FEC failure report marks the ranges of its channel that are real by its cycle. Those
  // skip FEC wait at a declaration long after the report, while a range made real one cycle
  // after the report waits for FEC_WAIT.
  task automatic test_fec_mark();
    longint real_at[3];
    set_timers(3000, 50000, 120000, 3, 1000, 200000);
    csr_chan_fec[2] = 1;
    set_busy(2, 1);
    open_real(2, 0, 10, 20);
    wait_events();
    real_at[0] = sl[idx(2, 0)].t_real;
    idle(90);
    send(HFH_RNG_OPEN, 2, 1, 30, 40);
    send(HFH_RNG_OPEN, 2, 2, 50, 60);
    send(HFH_RNG_REAL, 2, 1, 30, 40);
    send(HFH_RNG_REAL, 2, 2, 50, 60);
    while (ev_q.size() > 2) tick();
    fec_failure(2);
    wait_events();
    real_at[1] = sl[idx(2, 1)].t_real;
    real_at[2] = sl[idx(2, 2)].t_real;
    checks++;
    if (real_at[2] != real_at[1] + 1 || fail_time[2] != real_at[1])
      fail($sformatf("ch 2: report at %0d with slots real at %0d and %0d, the case needs the report with slot 1",
                     fail_time[2], real_at[1], real_at[2]));
    idle(3000 + SCAN_LATE + REQ_RISE + 20);
    expect_window("ch 2 slot 0 first request", sl[idx(2, 0)].t_first_req, real_at[0] + 3000,
                  real_at[0] + 3000 + SCAN_LATE + REQ_RISE);
    expect_window("ch 2 slot 1 first request", sl[idx(2, 1)].t_first_req, real_at[1] + 3000,
                  real_at[1] + 3000 + SCAN_LATE + REQ_RISE);
    checks++;
    if (sl[idx(2, 2)].total_req != 0) fail("ch 2 slot 2: requested before FEC_WAIT");
    idle(50000 + SCAN_LATE + 20);
    expect_window("ch 2 slot 2 first request", sl[idx(2, 2)].t_first_req, real_at[2] + 3000 + 50000,
                  real_at[2] + 3000 + SCAN_LATE + 50000 + SCAN_LATE + REQ_RISE);
    settle();
    expect_outcome(2, 0, 3, HFH_REL_RETRIES);
    expect_outcome(2, 1, 3, HFH_REL_RETRIES);
    expect_outcome(2, 2, 3, HFH_REL_RETRIES);
  endtask

  task automatic test_timeouts();
    longint t;

    // gap timeout during the FEC wait
    set_timers(256, 30000, 3000, 3, 1000, 100000);
    csr_chan_fec[1] = 1;
    set_busy(1, 1);
    idle(10);
    t = cycle + 1;
    open_real(1, 3, 50, 60);
    wait_events();
    settle();
    expect_outcome(1, 3, 0, HFH_REL_TIMEOUT);
    expect_window("gap timeout release", sl[idx(1, 3)].t_rel, t + 256 + 3000,
                  t + 1 + 256 + SCAN_LATE + 3000 + SCAN_LATE + REL_RISE);

    // hold timeout shorter than the skew window releases at the declaration
    set_timers(600, 30000, 100000, 3, 1000, 100);
    t = cycle + 1;
    open_real(6, 0, 50, 60);
    wait_events();
    settle();
    expect_outcome(6, 0, 0, HFH_REL_TIMEOUT);
    expect_window("hold timeout in skew", sl[idx(6, 0)].t_rel, t + 600, t + 1 + 600 + SCAN_LATE + REL_RISE);

    // hold timeout while requested
    set_timers(256, 30000, 100000, 5, 4000, 6000);
    t = cycle + 1;
    open_real(8, 1, 50, 60);
    wait_events();
    settle();
    expect_outcome(8, 1, 2, HFH_REL_TIMEOUT);
    expect_window("hold timeout while requested", sl[idx(8, 1)].t_rel, t + 6000,
                  t + 1 + 6000 + SCAN_LATE + REL_RISE);
  endtask

  task automatic test_force();
    set_timers(1000, 20000, 100000, 3, 1000, 100000);

    // oldest real range is not the lowest slot or the lowest range
    open_real(10, 2, 300, 310);
    open_real(10, 0, 100, 110);
    open_real(10, 1, 200, 210);
    send(HFH_RNG_OPEN, 10, 3, 400, 410);
    wait_events();
    idle(20);
    force_release(10);
    idle(30);
    checks++;
    if (sl[idx(10, 2)].rel_reason != HFH_REL_OVERFLOW)
      fail($sformatf("force did not release the oldest range (reason %0d)", sl[idx(10, 2)].rel_reason));
    expect_unreleased(10, 0);
    expect_unreleased(10, 1);

    // a channel with only a tentative range
    send(HFH_RNG_OPEN, 11, 0, 10, 20);
    wait_events();
    force_release(11);
    idle(600);
    expect_unreleased(11, 0);
    send(HFH_RNG_CLOSE, 11, 0);

    // oldest range already released and not yet closed
    hold_auto_close = 0;
    open_real(12, 0, 10, 20);
    open_real(12, 1, 30, 40);
    wait_events();
    force_release(12);
    idle(20);
    checks++;
    if (sl[idx(12, 0)].rel_reason != HFH_REL_OVERFLOW) fail("ch 12 slot 0 not released by force");
    force_release(12);
    idle(40);
    expect_unreleased(12, 1);
    send(HFH_RNG_CLOSE, 12, 0);
    wait_events();
    force_release(12);
    idle(20);
    checks++;
    if (sl[idx(12, 1)].rel_reason != HFH_REL_OVERFLOW) fail("ch 12 slot 1 not released by the third force");
    send(HFH_RNG_CLOSE, 12, 1);
    send(HFH_RNG_CLOSE, 10, 3);
    wait_events();
    hold_auto_close = 1;

    // a force while the release port is held
    rel_ready_pct = 0;
    open_real(13, 0, 10, 20);
    wait_events();
    force_release(13);
    idle(50);
    force_release(13);
    idle(50);
    rel_ready_pct = 100;
    settle();
    expect_outcome(13, 0, 0, HFH_REL_OVERFLOW);
  endtask

  // Forces of a channel whose ranges wrap its sequence field, as hold sends them for a far
  // placement (with the range events of that placement) at 1-, 2- and 8-byte widths.
  task automatic test_force_span();
    set_timers(2000, 20000, 100000, 3, 1000, 100000);
    csr_chan_prof[20*3+:3] = 3'd1;
    csr_chan_prof[21*3+:3] = 3'd2;
    csr_chan_prof[22*3+:3] = 3'd0;
    csr_chan_prof[23*3+:3] = 3'd1;

    // One byte. The older range sits below the wrap and the younger one across it. The
    // force comes in the cycle of the younger range's HFH_RNG_REAL and takes the older.
    open_real(20, 2, 236, 250);
    wait_events();
    idle(10);
    send(HFH_RNG_OPEN, 20, 0, 251, 40);
    send(HFH_RNG_REAL, 20, 0, 251, 40);
    while (ev_q.size() > 1) tick();
    force_release(20);
    idle(30);
    checks++;
    if (sl[idx(20, 2)].rel_reason != HFH_REL_OVERFLOW)
      fail($sformatf("ch 20: force did not release the older range (reason %0d)", sl[idx(20, 2)].rel_reason));
    expect_unreleased(20, 0);

    // A second far placement takes the range across the wrap, whose request would carry
    // a count masked to the width.
    send(HFH_RNG_OPEN, 20, 1, 42, 100);
    send(HFH_RNG_REAL, 20, 1, 42, 100);
    while (ev_q.size() > 1) tick();
    force_release(20);
    idle(30);
    checks++;
    if (sl[idx(20, 0)].rel_reason != HFH_REL_OVERFLOW)
      fail($sformatf("ch 20: second force did not release the range across the wrap (reason %0d)",
                     sl[idx(20, 0)].rel_reason));
    expect_unreleased(20, 1);

    // Two bytes with the head range still tentative across the wrap. Only the real range
    // above it is released, and hold closes the head with it.
    send(HFH_RNG_OPEN, 21, 0, 65530, 4);
    open_real(21, 1, 10, 16394);
    while (ev_q.size() > 1) tick();
    force_release(21);
    idle(30);
    checks++;
    if (sl[idx(21, 1)].rel_reason != HFH_REL_OVERFLOW)
      fail($sformatf("ch 21: force did not release the real range (reason %0d)", sl[idx(21, 1)].rel_reason));
    if (sl[idx(21, 0)].state != ST_FREE) fail("ch 21: tentative head range left open below the release");

    // Eight bytes. The force in the cycle of the channel's first HFH_RNG_REAL releases that
    // range, which wraps the field.
    send(HFH_RNG_OPEN, 22, 3, -5, 20);
    send(HFH_RNG_REAL, 22, 3, -5, 20);
    while (ev_q.size() > 1) tick();
    force_release(22);
    idle(30);
    checks++;
    if (sl[idx(22, 3)].rel_reason != HFH_REL_OVERFLOW)
      fail($sformatf("ch 22: force did not release the first real range (reason %0d)", sl[idx(22, 3)].rel_reason));
    open_real(22, 0, 22, 64'h4000_0000_0000_0016);
    wait_events();

    // One byte with only a tentative range. The force changes nothing, and the range runs
    // its timers once it is real.
    send(HFH_RNG_OPEN, 23, 0, 250, 70);
    while (ev_q.size() > 0) tick();
    force_release(23);
    idle(30);
    expect_unreleased(23, 0);
    send(HFH_RNG_REAL, 23, 0, 250, 70);
    idle(2000 + 300);
    checks++;
    if (sl[idx(23, 0)].total_req != 1 || sl[idx(23, 0)].rel_reason != -1)
      fail($sformatf("ch 23: %0d requests and release %0d after the force, expected one request",
                     sl[idx(23, 0)].total_req, sl[idx(23, 0)].rel_reason));
    settle();
    expect_outcome(20, 1, 3, HFH_REL_RETRIES);
    expect_outcome(22, 0, 3, HFH_REL_RETRIES);
    expect_outcome(23, 0, 3, HFH_REL_RETRIES);
  endtask

  task automatic test_close();
    int limit;

    // a waiting request withdrawn by a close, then the slot opened again at once
    set_timers(256, 20000, 100000, 2, 1000, 100000);
    req_ready_pct = 0;
    open_real(20, 1, 500, 520);
    wait_events();
    limit = 0;
    while (!(gap_req_valid && gap_req_channel == 20 && gap_req_slot == 1) && limit < 2000) begin
      tick();
      limit++;
    end
    checks++;
    if (limit >= 2000) fail("no request offered for ch 20 slot 1");
    idle(5);
    send(HFH_RNG_CLOSE, 20, 1);
    open_real(20, 1, 600, 610);
    wait_events();
    idle(20);
    expect_unreleased(20, 1);
    req_ready_pct = 100;
    settle();
    expect_outcome(20, 1, 2, HFH_REL_RETRIES);

    // a waiting release withdrawn by a close
    set_timers(256, 20000, 100000, 0, 1000, 100000);
    rel_ready_pct = 0;
    open_real(21, 2, 5, 6);
    wait_events();
    limit = 0;
    while (!(gap_rel_valid && gap_rel_channel == 21) && limit < 2000) begin
      tick();
      limit++;
    end
    checks++;
    if (limit >= 2000) fail("no release offered for ch 21 slot 2");
    idle(3);
    send(HFH_RNG_CLOSE, 21, 2);
    wait_events();
    rel_ready_pct = 100;
    idle(600);
    expect_unreleased(21, 2);

    // a tentative range closed, a real one closed in skew
    send(HFH_RNG_OPEN, 22, 0, 5, 6);
    open_real(22, 1, 7, 9);
    wait_events();
    idle(30);
    send(HFH_RNG_CLOSE, 22, 0);
    send(HFH_RNG_CLOSE, 22, 1);
    wait_events();
    idle(800);
    expect_unreleased(22, 0);
    expect_unreleased(22, 1);
  endtask

  task automatic test_update();
    set_timers(256, 20000, 100000, 3, 1500, 100000);
    csr_chan_prof[31*3+:3] = 3'd2;
    send(HFH_RNG_OPEN, 30, 0, 100, 200);
    send(HFH_RNG_UPDATE, 30, 0, 120, 200);
    send(HFH_RNG_REAL, 30, 0, 130, 200);
    send(HFH_RNG_REAL, 30, 0, 130, 190);  // real again is an update
    open_real(31, 2, 65530, 6);
    wait_events();
    idle(1000);
    send(HFH_RNG_UPDATE, 30, 0, 150, 190);
    send(HFH_RNG_UPDATE, 31, 2, 65534, 6);
    wait_events();

    // an update while the request waits at the port
    req_ready_pct = 0;
    idle(1500);
    send(HFH_RNG_UPDATE, 30, 0, 160, 190);
    wait_events();
    idle(20);
    req_ready_pct = 100;
    settle();
    expect_outcome(30, 0, 3, HFH_REL_RETRIES);
    expect_outcome(31, 2, 3, HFH_REL_RETRIES);
  endtask

  task automatic test_backpressure();
    set_timers(100, 20000, 200000, 3, 800, 200000);
    req_ready_pct = 5;
    rel_ready_pct = 30;
    for (int c = 40; c < 48; c++) begin
      open_real(c, c % 4, 1000 * c, 1000 * c + 5);
      open_real(c, (c + 1) % 4, 1000 * c + 10, 1000 * c + 12);
    end
    wait_events();
    settle();
    for (int c = 40; c < 48; c++) begin
      expect_outcome(c, c % 4, 3, HFH_REL_RETRIES);
      expect_outcome(c, (c + 1) % 4, 3, HFH_REL_RETRIES);
    end
  endtask

  task automatic test_many();
    set_timers(256, 20000, 200000, 2, 2000, 200000);
    for (int c = 0; c < 64; c++) for (int s = 0; s < 4; s++) open_real(c, s, 100 * s + 1, 100 * s + 50);
    wait_events();
    settle();
    for (int c = 0; c < 64; c++) for (int s = 0; s < 4; s++) expect_outcome(c, s, 2, HFH_REL_RETRIES);
  endtask

  task automatic test_clear_mid(bit hard);
    set_timers(256, 20000, 200000, 3, 1000, 200000);
    req_ready_pct = 0;
    rel_ready_pct = 0;
    for (int c = 0; c < 8; c++) open_real(c, c % 4, 10, 20);
    open_real(9, 0, 10, 20);
    send(HFH_RNG_OPEN, 9, 1, 30, 40);
    wait_events();
    idle(700);
    checks++;
    if (!gap_req_valid) fail("no request waiting before the reset");
    if (hard) hard_reset(3);
    else datapath_clear(16);

    // first cycle after the reset
    req_ready_pct = 100;
    rel_ready_pct = 100;
    open_real(3, 3, 70, 80);
    open_real(9, 1, 30, 40);
    wait_events();
    settle();
    expect_outcome(3, 3, 3, HFH_REL_RETRIES);
    expect_outcome(9, 1, 3, HFH_REL_RETRIES);
    for (int c = 0; c < 8; c++) if (c != 3) expect_unreleased(c, c % 4);
  endtask

  // RANDOM
  longint next_first[64];

  task automatic random_timers();
    set_timers(urand(600), urand(3000), 500 + urand(8000), urand(5), 100 + urand(2000), 500 + urand(10000));
  endtask

  task automatic random_run(int channels, int cycles, int event_pct, bit with_resets);
    for (int c = 0; c < 64; c++) begin
      next_first[c] = 1000;
      csr_chan_prof[c*3+:3] = 3'(urand(8));
      csr_chan_fec[c] = urand(2);
      fec_busy[c] = urand(2);
    end
    random_timers();
    for (int n = 0; n < cycles; n++) begin
      if (ev_q.size() == 0 && urand(100) < event_pct) begin
        int ch;
        int s;
        int i;
        int what;
        ch = urand(channels);
        s = urand(4);
        i = idx(ch, s);
        what = urand(100);
        if (sl[i].state == ST_FREE && what < 50) begin
          longint first;
          first = next_first[ch];
          next_first[ch] += 5 + urand(40);
          if (urand(4) == 0) send(HFH_RNG_OPEN, ch, s, first, first + 1 + urand(3));
          else open_real(ch, s, first, first + 1 + urand(3));
        end else if (sl[i].state == ST_TENT && what < 60) begin
          send(HFH_RNG_REAL, ch, s, sl[i].first, sl[i].last_end);
        end else if (sl[i].state != ST_FREE && what < 70) begin
          send(HFH_RNG_UPDATE, ch, s, sl[i].first + 1, sl[i].last_end + 1);
        end else if (sl[i].state != ST_FREE && what < 80) begin
          send(HFH_RNG_CLOSE, ch, s);
        end else if (what < 84) begin
          force_release(ch);
        end else if (what < 86) begin
          fec_failure(ch);
        end else if (what < 88) begin
          set_busy(ch, !fec_busy[ch]);
        end
      end
      if (urand(20000) == 0) begin
        req_ready_pct = urand(101);
        rel_ready_pct = urand(101);
      end
      if (with_resets && urand(15000) == 0) begin
        if (urand(4) == 0) hard_reset(2 + urand(4));
        else datapath_clear(16);
        send(HFH_RNG_OPEN, 0, 0, 5, 6);
        send(HFH_RNG_REAL, 0, 0, 5, 6);
      end
      tick();
    end
    req_ready_pct = 100;
    rel_ready_pct = 100;
    settle();
  endtask

  task automatic run_test(string name);
    case (name)
      "gap_skew_request": test_skew_request();
      "gap_retry_zero": test_retry_zero();
      "gap_fec_wait": test_fec_wait();
      "gap_fec_fail": test_fec_fail();
      "gap_timeouts": test_timeouts();
      "gap_fec_mark": test_fec_mark();
      "gap_force": test_force();
      "gap_force_span": test_force_span();
      "gap_close": test_close();
      "gap_update": test_update();
      "gap_backpressure": test_backpressure();
      "gap_many": test_many();
      "gap_clear": test_clear_mid(0);
      "gap_reset": test_clear_mid(1);
      "gap_random_1": random_run(8, 150000, 10, 0);
      "gap_random_2": random_run(64, 150000, 30, 0);
      "gap_random_3": begin
        req_ready_pct = 20;
        rel_ready_pct = 50;
        random_run(16, 150000, 15, 0);
      end
      "gap_random_reset": random_run(16, 150000, 15, 1);
      default: fail($sformatf("unknown test %s", name));
    endcase
  endtask
