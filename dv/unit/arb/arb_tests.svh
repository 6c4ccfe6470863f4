localparam bit [79:0] S1 = 80'h1;
localparam bit [79:0] S2 = 80'h2;
localparam bit [79:0] S3 = 80'h3;
localparam bit [79:0] S5 = 80'h5;
localparam bit [79:0] S7 = 80'h7;

// Every decision kind on one channel.
task automatic test_decide();
  bit [3:0] tag;
  data(LA, 1, S1, 100, 5);
  expect_dec(LA, ACT_DIRECT, 100, 0, 3'b010);
  idle(15);
  data(LA, 1, S1, 105, 3);
  expect_dec(LA, ACT_DIRECT, 105, 0, 3'b000);
  idle(15);
  data(LB, 1, S1, 103, 7);
  expect_dec(LB, ACT_DIRECT, 108, 5, 3'b000);
  idle(15);
  data(LA, 1, S1, 100, 5);
  expect_dec(LA, ACT_DISCARD);
  idle(5);

  // beyond E: held, then the range before it is released
  data(LA, 1, S1, 115, 3);
  expect_dec(LA, ACT_HOLD, 115, 0, 3'b000);
  idle(15);
  release_expect(1, 115, ACT_DIRECT);
  offer_kept(1, 115, ACT_DIRECT, 115, 0, 3'b001);
  idle(15);

  // a pending winner holds back another line
  tag = send(LA, KIND_DATA, 1, S1, 118, 2, 0, -1);
  expect_dec(LA, ACT_DIRECT, 118, 0, 3'b000);
  idle(3);
  data(LB, 1, S1, 120, 2);
  expect_dec(LB, ACT_HOLD, 120, 0, 3'b000);
  idle(2);
  check_line(LA, tag, 0);
  idle(15);
  offer_kept(1, 120, ACT_DIRECT, 120, 0, 3'b000);
  idle(15);

  // a packet in another lane holds back another line, and its held copy is a duplicate later
  data(LA, 1, S1, 122, 2, 0, 0);
  expect_dec(LA, ACT_DIRECT, 122, 0, 3'b000);
  tick();
  data(LB, 1, S1, 124, 3);
  expect_dec(LB, ACT_HOLD, 124, 0, 3'b000);
  idle(15);
  data(LA, 1, S1, 124, 3);
  expect_dec(LA, ACT_DIRECT, 124, 0, 3'b000);
  idle(15);
  offer_kept(1, 124, ACT_DISCARD);
  data(LREC, 1, S1, 126, 3);
  expect_dec(LREC, ACT_DIRECT, 127, 1, 3'b100);
  idle(15);

  // new session, held until its check, then started; then the previous one
  data(LA, 1, S2, 1, 3);
  expect_dec(LA, ACT_HOLD, 1, 0, 3'b010);
  idle(15);
  session_start(1, 1);
  idle(15);
  data(LB, 1, S1, 129, 2);
  expect_dec(LB, ACT_DISCARD);
  idle(5);

  // heartbeat and end of session
  void'(send(LA, KIND_HEARTBEAT, 1, S2, 4, 0));
  expect_dec(LA, ACT_DISCARD);
  idle(5);
  void'(send(LA, KIND_HEARTBEAT, 1, S2, 9, 0));
  expect_dec(LA, ACT_HOLD, 9, 0, 3'b000);
  idle(15);
  release_expect(1, 9, ACT_DIRECT);
  offer_kept(1, 9, ACT_DISCARD, 0, -1, -1, 0, 0);
  data(LA, 1, S2, 9, 2);
  expect_dec(LA, ACT_DIRECT, 9, 0, 3'b001);
  idle(15);
  void'(send(LA, KIND_EOS, 1, S2, 11, 16'hFFFF));
  expect_dec(LA, ACT_DISCARD);
  idle(5);
  void'(send(LA, KIND_EOS, 1, S2, 13, 16'hFFFF));
  expect_dec(LA, ACT_HOLD, 13, 0, 3'b000);
  idle(5);
  data(LB, 1, S2, 11, 4);
  expect_dec(LB, ACT_DIRECT, 11, 0, 3'b000);
  idle(15);
  offer_kept(1, 13, ACT_DISCARD, 0, -1, -1, 0, 0);

  // parity and dropped packets, heartbeats of other sessions
  void'(send(LR, KIND_PARITY, 1, S2, 15, 1));
  expect_dec(LR, ACT_DISCARD);
  void'(send(LA, KIND_DROP, 1, S2, 15, 1));
  expect_dec(LA, ACT_DISCARD);
  idle(5);
  void'(send(LA, KIND_HEARTBEAT, 1, S3, 40, 0));
  idle(3);
  void'(send(LA, KIND_HEARTBEAT, 1, S1, 200, 0));
  idle(3);
  data(LA, 1, S2, 15, 1);
  expect_dec(LA, ACT_DIRECT, 15, 0, 3'b000);
  idle(15);
  check_stat(1, 1, 16);

  // CHAN_STATE saturates its packet count at 7. A line's next handle is ready three cycles
  // after its last take.
  lat_min = 60;
  lat_max = 60;
  for (int n = 0; n < 9; n++) begin
    data(LA, 1, S2, 16 + n, 1, 0, 0);
    expect_dec(LA, ACT_DIRECT, 16 + n, 0, 3'b000);
    idle(3);
  end
  check_stat(1, 1, 25);
  if (stat_state[5:3] !== 3'd7) fail("CHAN_STATE packet count not saturated at 7");
  lat_min = 3;
  lat_max = 8;
endtask

// Headers of several lines in one cycle, and back-to-back cycles.
task automatic test_same_cycle();
  bit [3:0] tag;
  data(LA, 2, S1, 200, 1);
  data(LB, 3, S1, 10, 1);
  data(LR, 4, S1, 20, 1);
  data(LREC, 5, S1, 30, 1);
  idle(15);

  // the first line wins, the others overlap it and shadow it
  data(LA, 2, S1, 201, 4);
  data(LB, 2, S1, 201, 4);
  data(LR, 2, S1, 201, 4);
  expect_dec(LA, ACT_DIRECT, 201, 0, 3'b000);
  expect_dec(LB, ACT_SHADOW, 201, 0, 3'b000);
  expect_dec(LR, ACT_SHADOW, 201, 0, 3'b000);
  idle(15);

  data(LA, 2, S1, 205, 5);
  data(LB, 2, S1, 207, 5);
  data(LR, 2, S1, 210, 5);
  expect_dec(LA, ACT_DIRECT, 205, 0, 3'b000);
  expect_dec(LB, ACT_HOLD, 207, 0, 3'b000);
  expect_dec(LR, ACT_HOLD, 210, 0, 3'b000);
  idle(15);

  data(LA, 2, S1, 205, 5);
  data(LB, 2, S1, 210, 2);
  expect_dec(LA, ACT_DISCARD);
  expect_dec(LB, ACT_DIRECT, 210, 0, 3'b000);
  idle(15);
  offer_kept(2, 207, ACT_DISCARD);
  offer_kept(2, 210, ACT_DIRECT, 212, 2, 3'b000);
  idle(15);

  data(LA, 3, S1, 11, 2);
  data(LB, 4, S1, 21, 2);
  data(LR, 5, S1, 31, 2);
  data(LREC, 6, S1, 0, 2);
  expect_dec(LA, ACT_DIRECT, 11, 0, 3'b000);
  expect_dec(LB, ACT_DIRECT, 21, 0, 3'b000);
  expect_dec(LR, ACT_DIRECT, 31, 0, 3'b000);
  expect_dec(LREC, ACT_DIRECT, 0, 0, 3'b110);
  idle(15);

  // back to back on other lines: the later headers see the earlier one's E
  data(LA, 2, S1, 215, 3, 0, 0);
  expect_dec(LA, ACT_DIRECT, 215, 0, 3'b000);
  tick();
  data(LB, 2, S1, 215, 3);
  expect_dec(LB, ACT_DISCARD);
  tick();
  data(LR, 2, S1, 216, 4);
  expect_dec(LR, ACT_HOLD, 216, 0, 3'b000);
  idle(15);
  offer_kept(2, 216, ACT_DIRECT, 218, 2, 3'b000);
  idle(15);

  // back to back on one line: the second header finds no handle
  data(LA, 2, S1, 220, 2, 0, 0);
  expect_dec(LA, ACT_DIRECT, 220, 0, 3'b000);
  tick();
  data(LA, 2, S1, 222, 2, 0, 0);
  expect_dec(LA, ACT_DISCARD);
  idle(15);

  // a bad check restores E for a header of the same line in the check's cycle
  tag = send(LA, KIND_DATA, 2, S1, 222, 3, 1, 3);
  expect_dec(LA, ACT_DIRECT, 222, 0, 3'b000);
  expect_chk(LA, 1, 222, 225);
  idle(3);
  data(LA, 2, S1, 222, 3);
  expect_dec(LA, ACT_DIRECT, 222, 0, 3'b000);
  idle(15);

  // and for another line, which is held while the cancelled packet is in its lane
  tag = send(LA, KIND_DATA, 2, S1, 225, 2, 1, 2);
  expect_dec(LA, ACT_DIRECT, 225, 0, 3'b000);
  expect_chk(LA, 1, 225, 227);
  idle(2);
  data(LB, 2, S1, 225, 2);
  expect_dec(LB, ACT_HOLD, 225, 0, 3'b000);
  idle(15);
  offer_kept(2, 225, ACT_DIRECT, 225, 0, 3'b000);
  idle(15);

  // a heartbeat that fails with its own header leaves nothing for the next line
  void'(send(LA, KIND_HEARTBEAT, 2, S1, 240, 0, 1, 0));
  data(LB, 2, S1, 227, 2);
  expect_dec(LA, ACT_HOLD, 240, 0, 3'b000);
  expect_dec(LB, ACT_DIRECT, 227, 0, 3'b000);
  idle(15);

  // four lines of one channel
  data(LA, 2, S1, 229, 2);
  data(LB, 2, S1, 230, 3);
  data(LR, 2, S1, 231, 3);
  data(LREC, 2, S1, 233, 3);
  expect_dec(LA, ACT_DIRECT, 229, 0, 3'b000);
  expect_dec(LB, ACT_HOLD, 230, 0, 3'b000);
  expect_dec(LR, ACT_HOLD, 231, 0, 3'b000);
  expect_dec(LREC, ACT_HOLD, 233, 0, 3'b100);
  idle(15);
  offer_kept(2, 230, ACT_DIRECT, 231, 1, 3'b000);
  offer_kept(2, 231, ACT_DIRECT, 233, 2, 3'b000);
  offer_kept(2, 233, ACT_DIRECT, 234, 1, 3'b100);
  idle(15);

  // first packets of a new channel on two lines at once: the second shadows the first
  data(LB, 7, S1, 500, 2);
  data(LR, 7, S1, 500, 2);
  expect_dec(LB, ACT_DIRECT, 500, 0, 3'b010);
  expect_dec(LR, ACT_SHADOW, 500, 0, 3'b000);
  idle(15);

  // a new session on A and the current one on B in the same cycle
  data(LA, 7, S2, 1, 2);
  data(LB, 7, S1, 500, 2);
  expect_dec(LA, ACT_HOLD, 1, 0, 3'b010);
  expect_dec(LB, ACT_DISCARD);
  idle(15);
  session_start(7, 1);
  idle(15);
  check_stat(2, 1, 236);
  check_stat(7, 1, 3);
endtask

// A frame check and a header of the same channel in one cycle.
task automatic test_check_meet();
  bit [3:0] tag;
  data(LA, 20, S1, 390, 10);
  idle(15);
  tag = send(LA, KIND_DATA, 20, S1, 400, 10, 0, -1);
  expect_dec(LA, ACT_DIRECT, 400, 0, 3'b000);
  idle(3);
  check_line(LA, tag, 1);
  expect_chk(LA, 1, 400, 410);
  data(LB, 20, S1, 400, 10);
  expect_dec(LB, ACT_HOLD, 400, 0, 3'b000);
  idle(15);
  offer_kept(20, 400, ACT_DIRECT, 400, 0, 3'b000);
  idle(15);

  tag = send(LA, KIND_DATA, 20, S1, 410, 5, 0, -1);
  expect_dec(LA, ACT_DIRECT, 410, 0, 3'b000);
  idle(3);
  check_line(LA, tag, 1);
  expect_chk(LA, 1, 410, 415);
  data(LA, 20, S1, 410, 5);
  expect_dec(LA, ACT_DIRECT, 410, 0, 3'b000);
  idle(15);

  tag = send(LA, KIND_DATA, 20, S1, 415, 5, 0, -1);
  expect_dec(LA, ACT_DIRECT, 415, 0, 3'b000);
  idle(3);
  check_line(LA, tag, 0);
  expect_chk(LA, 0);
  data(LB, 20, S1, 415, 5);
  expect_dec(LB, ACT_DISCARD);
  idle(15);

  // bad check of one channel with headers of others
  tag = send(LR, KIND_DATA, 20, S1, 420, 2, 0, -1);
  expect_dec(LR, ACT_DIRECT, 420, 0, 3'b000);
  idle(3);
  check_line(LR, tag, 1);
  expect_chk(LR, 1, 420, 422);
  data(LA, 21, S1, 7, 1);
  data(LB, 20, S1, 422, 1);
  expect_dec(LA, ACT_DIRECT, 7, 0, 3'b010);
  expect_dec(LB, ACT_HOLD, 422, 0, 3'b000);
  idle(15);
  check_stat(20, 1, 420);

  // a header while its line's previous check is still open is dropped
  tag = send(LA, KIND_DATA, 20, S1, 420, 2, 0, -1);
  expect_dec(LA, ACT_DIRECT, 420, 0, 3'b000);
  idle(15);
  data(LA, 22, S1, 5, 1);
  expect_dec(LA, ACT_DISCARD);
  idle(3);
  check_line(LA, tag, 0);
  idle(15);
  offer_kept(20, 422, ACT_DIRECT, 422, 0, 3'b000);
  idle(15);

  // a heartbeat with its own good check moves no E, so the next line's packet at its s in the
  // same cycle is held beyond E as well
  void'(send(LA, KIND_HEARTBEAT, 20, S1, 430, 0, 0, 0));
  data(LB, 20, S1, 430, 2);
  expect_dec(LA, ACT_HOLD, 430, 0, 3'b000);
  expect_dec(LB, ACT_HOLD, 430, 0, 3'b000);
  idle(15);
  check_stat(20, 1, 423);
  release_expect(20, 430, ACT_DIRECT);
  offer_kept(20, 430, ACT_DISCARD, 0, -1, -1, 0, 0);
  offer_kept(20, 430, ACT_DIRECT, 430, 0, 3'b001, 0, 2);
  idle(15);
  check_stat(20, 1, 432);
endtask

// A late bad check of a partly skipped winner cancels only what it delivered.
task automatic test_partial_cancel();
  data(LA, 7, S1, 100, 5);
  expect_dec(LA, ACT_DIRECT, 100, 0, 3'b010);
  idle(15);
  data(LREC, 7, S1, 100, 10, 1, 3);
  expect_dec(LREC, ACT_DIRECT, 105, 5, 3'b100);
  expect_chk(LREC, 1, 105, 110);
  idle(20);
  check_stat(7, 1, 105);
  data(LB, 7, S1, 105, 5);
  expect_dec(LB, ACT_DIRECT, 105, 0, 3'b000);
  idle(15);
  data(LA, 7, S1, 100, 10);
  expect_dec(LA, ACT_DISCARD);
  idle(5);
  check_stat(7, 1, 110);
endtask

// Sessions with a lagging line, and a failed switch.
task automatic test_session_lag();
  data(LA, 8, S1, 95, 5);
  expect_dec(LA, ACT_DIRECT, 95, 0, 3'b010);
  idle(15);
  data(LA, 8, S2, 1, 3);
  expect_dec(LA, ACT_HOLD, 1, 0, 3'b010);
  idle(15);
  session_start(8, 1);
  idle(15);
  data(LB, 8, S1, 95, 5);
  expect_dec(LB, ACT_DISCARD);
  idle(5);
  data(LB, 8, S2, 1, 3);
  expect_dec(LB, ACT_DISCARD);
  idle(5);
  data(LB, 8, S2, 4, 2);
  expect_dec(LB, ACT_DIRECT, 4, 0, 3'b000);
  idle(15);

  // a new session whose packet fails leaves nothing behind
  data(LA, 8, S3, 1, 1, 1);
  expect_dec(LA, ACT_HOLD, 1, 0, 3'b010);
  expect_res(LA, 1);
  idle(15);
  check_stat(8, 1, 6);
  data(LA, 8, S2, 6, 2);
  expect_dec(LA, ACT_DIRECT, 6, 0, 3'b000);
  idle(15);
  data(LB, 8, S1, 100, 1);
  expect_dec(LB, ACT_DISCARD);
  idle(5);
  data(LB, 8, S3, 1, 1);
  expect_dec(LB, ACT_HOLD, 1, 0, 3'b010);
  idle(15);
  session_start(8, 1);
  idle(15);
  data(LA, 8, S2, 8, 1);
  expect_dec(LA, ACT_DISCARD);
  idle(5);
  check_stat(8, 1, 2);
endtask

// Corrupted fields of packets with bad checks leave no lasting state.
task automatic test_corrupt();
  data(LA, 9, S7, 990, 10);
  expect_dec(LA, ACT_DIRECT, 990, 0, 3'b010);
  idle(15);
  data(LA, 9, S5, 1000, 3, 1);
  expect_dec(LA, ACT_HOLD, 1000, 0, 3'b010);
  expect_res(LA, 1);
  idle(15);
  data(LB, 9, S7, 1000, 3);
  expect_dec(LB, ACT_DIRECT, 1000, 0, 3'b000);
  idle(15);
  data(LA, 9, S7, 1003, 32778, 1);
  expect_dec(LA, ACT_DIRECT, 1003, 0, 3'b000);
  expect_chk(LA, 1, 1003, 1003 + 32778);
  idle(15);
  check_stat(9, 1, 1003);
  data(LB, 9, S7, 1003, 2);
  expect_dec(LB, ACT_DIRECT, 1003, 0, 3'b000);
  idle(15);
  data(LA, 9, S7, 5000000, 2, 1);
  expect_dec(LA, ACT_HOLD, 5000000, 0, 3'b000);
  expect_res(LA, 1);
  idle(15);
  data(LB, 9, S7, 1005, 1);
  expect_dec(LB, ACT_DIRECT, 1005, 0, 3'b000);
  idle(15);
  void'(send(LA, KIND_HEARTBEAT, 9, S7, 900000, 0, 1, 2));
  idle(15);
  data(LB, 9, S7, 1006, 1);
  expect_dec(LB, ACT_DIRECT, 1006, 0, 3'b000);
  idle(15);
  check_stat(9, 1, 1007);

  // the first packet after a reset fails: the channel has no state again
  data(LA, 21, S1, 50, 2, 1);
  expect_dec(LA, ACT_DIRECT, 50, 0, 3'b010);
  expect_chk(LA, 1, 50, 52);
  idle(15);
  check_stat(21, 0);
  data(LB, 21, S1, 50, 2);
  expect_dec(LB, ACT_DIRECT, 50, 0, 3'b010);
  idle(15);
endtask

// Sequence wrap at 1-byte and 2-byte widths.
task automatic test_wrap();
  set_channel_profile(10, 1);
  set_channel_profile(22, 2);
  idle(2);
  data(LA, 10, S1, 250, 5);
  expect_dec(LA, ACT_DIRECT, 250, 0, 3'b010);
  idle(15);
  data(LA, 10, S1, 255, 5);
  expect_dec(LA, ACT_DIRECT, 255, 0, 3'b000);
  idle(15);
  data(LB, 10, S1, 4, 4);
  expect_dec(LB, ACT_DIRECT, 4, 0, 3'b000);
  idle(15);
  data(LA, 10, S1, 254, 2);
  expect_dec(LA, ACT_DISCARD);
  idle(5);
  data(LA, 10, S1, 2, 10);
  expect_dec(LA, ACT_DIRECT, 8, 6, 3'b000);
  idle(15);
  data(LB, 10, S1, 200, 1);
  expect_dec(LB, ACT_DISCARD);
  idle(5);
  data(LB, 10, S1, 141, 1);
  expect_dec(LB, ACT_DISCARD);
  idle(5);
  data(LB, 10, S1, 139, 1);
  expect_dec(LB, ACT_HOLD, 139, 0, 3'b000);
  idle(15);
  release_expect(10, 139, ACT_DIRECT);
  offer_kept(10, 139, ACT_DIRECT, 139, 0, 3'b001);
  idle(15);
  check_stat(10, 1, 140);

  // a release far ahead of E
  data(LA, 10, S1, 250, 4);
  expect_dec(LA, ACT_HOLD, 250, 0, 3'b000);
  idle(15);
  release_expect(10, 250, ACT_DIRECT);
  offer_kept(10, 250, ACT_DIRECT, 250, 0, 3'b001);
  idle(15);
  check_stat(10, 1, 254);

  data(LA, 22, S1, 65530, 10);
  expect_dec(LA, ACT_DIRECT, 65530, 0, 3'b010);
  idle(15);
  data(LB, 22, S1, 65535, 8);
  expect_dec(LB, ACT_DIRECT, 4, 5, 3'b000);
  idle(15);
  check_stat(22, 1, 7);
endtask

// Heartbeats beyond E, with good and bad checks.
task automatic test_heartbeat();
  bit [3:0] tag;
  data(LA, 11, S1, 50, 5);
  idle(15);
  void'(send(LA, KIND_HEARTBEAT, 11, S1, 55, 0));
  expect_dec(LA, ACT_DISCARD);
  idle(5);
  void'(send(LA, KIND_HEARTBEAT, 11, S1, 60, 0));
  expect_dec(LA, ACT_HOLD, 60, 0, 3'b000);
  idle(5);
  data(LB, 11, S1, 57, 3);
  expect_dec(LB, ACT_HOLD, 57, 0, 3'b000);
  idle(15);
  check_stat(11, 1, 55);
  release_expect(11, 57, ACT_DIRECT);
  offer_kept(11, 57, ACT_DIRECT, 57, 0, 3'b001);
  offer_kept(11, 60, ACT_DISCARD, 0, -1, -1, 0, 0);
  data(LA, 11, S1, 60, 2);
  expect_dec(LA, ACT_DIRECT, 60, 0, 3'b000);
  idle(15);
  data(LA, 11, S1, 62, 1);
  expect_dec(LA, ACT_DIRECT, 62, 0, 3'b000);
  idle(15);

  // own bad check with the header, and a bad check after it: the held packet is freed
  void'(send(LA, KIND_HEARTBEAT, 11, S1, 70, 0, 1, 0));
  expect_dec(LA, ACT_HOLD, 70, 0, 3'b000);
  idle(5);
  data(LA, 11, S1, 63, 2);
  expect_dec(LA, ACT_DIRECT, 63, 0, 3'b000);
  idle(15);
  tag = send(LA, KIND_HEARTBEAT, 11, S1, 80, 0, 0, -1);
  expect_dec(LA, ACT_HOLD, 80, 0, 3'b000);
  idle(2);
  data(LB, 11, S1, 65, 1);
  expect_dec(LB, ACT_DIRECT, 65, 0, 3'b000);
  idle(2);
  expect_res(LA, 1);
  check_line(LA, tag, 1);
  idle(5);
  data(LB, 11, S1, 65, 1);
  expect_dec(LB, ACT_DISCARD);
  idle(15);
  check_stat(11, 1, 66);

  // end of session at E, then beyond it with a copy beyond E as well
  void'(send(LR, KIND_EOS, 11, S1, 66, 16'hFFFF));
  expect_dec(LR, ACT_DISCARD);
  idle(5);
  void'(send(LR, KIND_EOS, 11, S1, 70, 16'hFFFF));
  expect_dec(LR, ACT_HOLD, 70, 0, 3'b000);
  idle(5);
  data(LB, 11, S1, 70, 1);
  expect_dec(LB, ACT_HOLD, 70, 0, 3'b000);
  idle(15);
  release_expect(11, 70, ACT_DIRECT);
  offer_kept(11, 70, ACT_DISCARD, 0, -1, -1, 0, 0);
  offer_kept(11, 70, ACT_DIRECT, 70, 0, 3'b001, 0, 1);
  idle(15);
  check_stat(11, 1, 71);
endtask

// Channel reset while a direct packet's check is open.
task automatic test_chan_reset();
  bit [3:0] tag;
  longint unsigned cancel_cycle;
  data(LA, 12, S1, 10, 10);
  idle(15);
  tag = send(LA, KIND_DATA, 12, S1, 20, 5, 0, -1);
  expect_dec(LA, ACT_DIRECT, 20, 0, 3'b000);
  idle(2);
  channel_reset(12);
  idle(1);
  data(LB, 12, S1, 20, 5);
  expect_dec(LB, ACT_DISCARD);
  data(LR, 13, S1, 3, 1);
  expect_dec(LR, ACT_DIRECT, 3, 0, 3'b010);
  idle(6);
  if (busy_seen !== 1'b1) fail("channel reset not busy with a check open");
  check_stat(12, 1, 25);
  if (stat_state[1] !== 1'b1 || stat_state[2] !== 1'b1) fail("CHAN_STATE not resetting and pending");
  check_line(LA, tag, 1);
  expect_chk(LA, 1, 20, 25);
  cancel_cycle = cycle + 2;
  while (!(model.clear_q.size() > 0 && model.clear_q[0].due == cycle)) begin
    if (cycle > cancel_cycle + 100) begin
      fail("channel reset never completed");
      break;
    end
    tick();
  end
  if (cycle <= cancel_cycle) fail("channel cleared before its cancel was sent");
  // first cycle with the reset done
  data(LA, 12, S1, 300, 2);
  expect_dec(LA, ACT_DIRECT, 300, 0, 3'b010);
  tick();
  if (busy_seen !== 1'b0) fail("channel reset still busy");
  idle(15);
  check_stat(12, 1, 302);

  // reset of an idle channel, then traffic in the cycle after
  channel_reset(13);
  tick();
  while (!(model.clear_q.size() > 0 && model.clear_q[0].due == cycle)) tick();
  data(LB, 13, S1, 9, 1);
  expect_dec(LB, ACT_DIRECT, 9, 0, 3'b010);
  idle(15);
  check_stat(13, 1, 10);

  // reset with a held packet whose check is open, and a candidate of the resetting channel
  tag = send(LB, KIND_DATA, 13, S1, 20, 2, 0, -1);
  expect_dec(LB, ACT_HOLD, 20, 0, 3'b000);
  idle(3);
  channel_reset(13);
  idle(3);
  offer(13, kept_handle(13, 20), 20, 2, 0, 0);
  expect_grant(ACT_DISCARD);
  wait_slot0();
  idle(3);
  check_line(LB, tag, 0);
  while (!(model.clear_q.size() > 0 && model.clear_q[0].due == cycle)) tick();
  idle(15);
  check_stat(13, 0);
endtask

// Quiesce, datapath clear and hardware reset in mid-traffic.
task automatic test_quiesce();
  bit [3:0] tag;
  data(LA, 14, S1, 10, 5);
  idle(15);
  tag = send(LA, KIND_DATA, 14, S1, 15, 5, 0, -1);
  expect_dec(LA, ACT_DIRECT, 15, 0, 3'b000);
  idle(2);
  quiesce_next = 1;
  data(LB, 14, S1, 15, 5);
  expect_dec(LB, ACT_DISCARD);
  idle(2);
  check_line(LA, tag, 1);
  expect_chk(LA, 1, 15, 20);
  idle(20);
  data(LB, 14, S1, 15, 5);
  expect_dec(LB, ACT_DISCARD);
  idle(3);
  quiesce_next = 0;
  tick();
  data(LB, 14, S1, 15, 5);
  expect_dec(LB, ACT_DIRECT, 15, 0, 3'b000);
  idle(15);

  // datapath clear with headers in both stages and a candidate waiting
  data(LA, 15, S1, 40, 2);
  expect_dec(LA, ACT_DIRECT, 40, 0, 3'b010);
  tick();
  data(LB, 16, S1, 50, 2);
  tick();
  data(LR, 17, S1, 60, 2);
  clear_next = 1;
  idle(16);
  clear_next = 0;
  data(LA, 14, S1, 20, 1);
  expect_dec(LA, ACT_DIRECT, 20, 0, 3'b010);
  idle(15);
  check_stat(14, 1, 21);
  check_stat(15, 0, 0);

  // a datapath clear ends a channel reset with a check still open
  tag = send(LA, KIND_DATA, 14, S1, 21, 2, 0, -1);
  expect_dec(LA, ACT_DIRECT, 21, 0, 3'b000);
  idle(2);
  channel_reset(14);
  idle(3);
  check_stat(14, 1, 23);
  clear_next = 1;
  idle(2);
  if (busy_seen !== 1'b0) fail("channel reset busy after a datapath clear");
  idle(14);
  clear_next = 0;
  tick();
  data(LB, 14, S1, 23, 1);
  expect_dec(LB, ACT_DIRECT, 23, 0, 3'b010);
  idle(15);

  // hardware reset in mid-traffic
  data(LA, 18, S1, 70, 2);
  tick();
  data(LB, 18, S1, 70, 2);
  rst_next = 0;
  idle(4);
  rst_next = 1;
  data(LA, 14, S1, 30, 1);
  expect_dec(LA, ACT_DIRECT, 30, 0, 3'b010);
  idle(15);
  check_stat(18, 0, 0);
endtask

// RANDOM TRAFFIC
typedef struct {
  int ch;
  bit [79:0] session;
  longint unsigned seq;
  int count;
  bit [2:0] kind;
  longint unsigned ready;
  bit lost;  // on every line, so only a release closes its range
} venue_t;

task automatic test_random(int n_packets, bit with_resets, bit skew = 0, int late_pct = 0);
  venue_t venue[$];
  longint unsigned next_seq[64];
  bit [79:0] session[64];
  int channels[$];
  int index[L];
  longint unsigned line_free[L];
  int line_delay[L];
  int drop_pct[L];
  longint unsigned last_fc[L];
  bit [3:0] tag;
  longint unsigned start;

  lat_min = 2;
  lat_max = 14;
  stall_pct = 2;
  cand_auto = 1;
  divert_pct = 3;
  release_wait = 24;
  admit_wait = 40;
  lost_pct = 30;
  for (int i = 0; i < 12; i++) begin
    int ch;
    ch = 30 + i;
    channels.push_back(ch);
    set_channel_profile(ch, (i < 6) ? 0 : urand(8));
    session[ch] = {48'h0, rnd()};
    next_seq[ch] = rnd();
  end
  idle(2);
  start = cycle;

  // venue stream
  for (int n = 0; n < n_packets; n++) begin
    venue_t v;
    int ch;
    int pick;
    ch = channels[urand(channels.size())];
    if (urand(100) < 2) begin
      session[ch] = {48'h0, rnd()};
      next_seq[ch] = 1 + urand(100);
    end
    v.ch = ch;
    v.session = session[ch];
    v.seq = next_seq[ch] & model.mask(ch);
    pick = urand(100);
    if (pick < 5) begin
      v.kind = KIND_HEARTBEAT;
      v.count = 0;
    end else if (pick < 6) begin
      v.kind = KIND_EOS;
      v.count = 16'hFFFF;
    end else begin
      v.kind = KIND_DATA;
      v.count = 1 + urand(6);
    end
    if (v.kind == KIND_DATA) next_seq[ch] = (next_seq[ch] + v.count) & model.mask(ch);
    v.ready = start + 4 * n;
    v.lost = urand(100) < 2;
    venue.push_back(v);
  end

  line_delay[LA] = 0;
  line_delay[LB] = 4 + urand(20);
  line_delay[LR] = 10 + urand(30);
  if (skew) begin
    // every line leads some channels' packets, with long lane stalls
    line_delay[LA] = urand(6);
    line_delay[LB] = urand(6);
    line_delay[LR] = urand(6);
    stall_pct = 6;
  end
  line_delay[LREC] = 0;
  drop_pct[LA] = 6;
  drop_pct[LB] = 6;
  drop_pct[LR] = 15;
  drop_pct[LREC] = 0;
  for (int l = 0; l < L; l++) begin
    index[l] = 0;
    line_free[l] = cycle;
    last_fc[l] = 0;
  end

  // A line's headers are at least three cycles apart, as its handle needs.
  while (index[LA] < venue.size() || index[LB] < venue.size() || index[LR] < venue.size()) begin
    if (with_resets && urand(1000) < 4 && !model.reset_active && !cur_reset) begin
      channel_reset(channels[urand(channels.size())]);
    end
    if (with_resets && urand(1000) < 2) quiesce_next = 1;
    else if (quiesce_next && urand(100) < 20) quiesce_next = 0;

    for (int l = 0; l < L; l++) begin
      if (cycle < line_free[l]) continue;
      if (l == LREC) begin
        // replays of recent packets
        int n;
        n = index[LA];
        if (n > 0 && urand(100) < 8) begin
          venue_t v;
          int fc_delay;
          bit bad;
          v = venue[n-1-urand((n < 40) ? n : 40)];
          if (v.kind == KIND_DATA) begin
            fc_delay = urand(3);
            if (fc_delay == 0 && last_fc[l] == cycle) fc_delay = 1;
            last_fc[l] = cycle + fc_delay;
            bad = urand(100) < 5;
            tag = send(l, v.kind, v.ch, v.session, v.seq, v.count, bad, fc_delay);
            line_free[l] = cycle + 3 + urand(3);
          end
        end
        continue;
      end
      while (index[l] < venue.size() && l == LR && (venue[index[l]].ch % 2) == 1) index[l]++;
      if (index[l] >= venue.size()) continue;
      if (venue[index[l]].ready + line_delay[l] > cycle) continue;
      begin
        venue_t v;
        int fc_delay;
        bit bad;
        int corrupt;
        v = venue[index[l]];
        index[l]++;
        if (urand(100) < drop_pct[l] || v.lost) continue;
        bad = urand(100) < 5;
        if (bad) begin
          corrupt = urand(6);
          if (corrupt == 0) v.seq = {rnd(), rnd()} & model.mask(v.ch);
          else if (corrupt == 1 && v.kind == KIND_DATA) v.count = urand(65536);
          else if (corrupt == 2) v.session = {48'h0, rnd()};
        end
        fc_delay = urand(3);
        // Some late checks keep shadows open long enough for hold to give some of them up.
        if (late_pct > 0 && urand(100) < late_pct) fc_delay = 3 + urand(6);
        if (fc_delay == 0 && last_fc[l] == cycle) fc_delay = 1;
        last_fc[l] = cycle + fc_delay;
        tag = send(l, v.kind, v.ch, v.session, v.seq, v.count, bad, fc_delay);
        line_free[l] = cycle + 3 + urand(3);
        if (line_free[l] < last_fc[l]) line_free[l] = last_fc[l];
      end
    end
    if (cycle % 2000 == 0) $display("cycle %0d: %0d packets kept in hold", cycle, model.kept.size());
    tick();
  end
  quiesce_next = 0;
  drain();
  drain_hold(5000);
  cand_auto = 0;
  drain();
  for (int i = 0; i < channels.size(); i++) check_stat(channels[i]);
  checks++;
  if (model.flight_releases == 0) fail("no range release met a diversion in flight");
endtask

// Recovery-line filter and the session read port.
task automatic test_rec_filter();
  // no request open: a reply is discarded and counted, a heartbeat is not filtered
  req_chan_open[7] = 0;
  model.rec_open_req[7] = 0;
  data(LREC, 7, S3, 100, 2);
  expect_dec(LREC, ACT_DISCARD);
  idle(15);
  send_heartbeat(LREC, 7, S3, 100);
  idle(15);

  // a request open: the reply is the channel's first packet
  req_chan_open[7] = 1;
  model.rec_open_req[7] = 1;
  data(LREC, 7, S3, 100, 2);
  expect_dec(LREC, ACT_DIRECT, 100, 0, 3'b110);
  idle(15);

  // unsolicited replies allowed while no request is open
  req_chan_open[7] = 0;
  model.rec_open_req[7] = 0;
  rec_unsolicited = 1;
  model.unsolicited = 1;
  data(LREC, 7, S3, 102, 2);
  expect_dec(LREC, ACT_DIRECT, 102, 0, 3'b100);
  idle(15);
  rec_unsolicited = 0;
  model.unsolicited = 0;

  // other lines are never filtered
  data(LA, 7, S3, 104, 1);
  expect_dec(LA, ACT_DIRECT, 104, 0, 3'b000);
  idle(15);

  // session read, one cycle after the channel is given
  session_random = 0;
  sess_rd_channel = 7;
  tick();
  tick();
  checks++;
  if (sess_rd_session !== S3) fail($sformatf("session read %h, expected %h", sess_rd_session, S3));
  session_random = 1;
  req_chan_open = '1;
  model.rec_open_req = '1;
  if (model.total_unmatched != 1)
    fail($sformatf("model counted %0d unmatched replies, expected 1", model.total_unmatched));
endtask

task automatic send_heartbeat(int line, int ch, bit [79:0] session, longint unsigned seq);
  bit [3:0] tag;
  tag = send(line, KIND_HEARTBEAT, ch, session, seq, 0, 0, 0);
endtask

// HOLD PORTS
// Offers answered DIRECT, DISCARD, HOLD and SHADOW.
task automatic test_cand_offer();
  bit [3:0] tag;
  data(LA, 41, S1, 100, 5);
  idle(15);
  data(LB, 41, S1, 110, 5);
  expect_dec(LB, ACT_HOLD, 110, 0, 3'b000);
  idle(4);
  data(LR, 41, S1, 120, 2);
  expect_dec(LR, ACT_HOLD, 120, 0, 3'b000);
  idle(15);

  // a range lies before it: HOLD, then the release and DIRECT
  offer_kept(41, 110, ACT_HOLD);
  release_expect(41, 110, ACT_DIRECT);
  offer_kept(41, 110, ACT_DIRECT, 110, 0, 3'b001);
  idle(15);

  // filled by a line copy first: DISCARD
  data(LA, 41, S1, 115, 7);
  expect_dec(LA, ACT_DIRECT, 115, 0, 3'b000);
  idle(15);
  offer_kept(41, 120, ACT_DISCARD);

  // overlapping the pending winner: SHADOW, freed by the winner's good check
  data(LB, 41, S1, 124, 2);
  expect_dec(LB, ACT_HOLD, 124, 0, 3'b000);
  idle(15);
  tag = send(LA, KIND_DATA, 41, S1, 122, 4, 0, -1);
  expect_dec(LA, ACT_DIRECT, 122, 0, 3'b000);
  idle(4);
  offer_kept(41, 124, ACT_SHADOW);
  check_line(LA, tag, 0);
  idle(15);

  // a shadow of a winner that fails is held again and released in order
  data(LB, 41, S1, 128, 2);
  expect_dec(LB, ACT_HOLD, 128, 0, 3'b000);
  idle(15);
  tag = send(LA, KIND_DATA, 41, S1, 126, 4, 0, -1);
  expect_dec(LA, ACT_DIRECT, 126, 0, 3'b000);
  idle(4);
  offer_kept(41, 128, ACT_SHADOW);
  check_line(LA, tag, 1);
  expect_chk(LA, 1, 126, 130);
  idle(15);
  offer_kept(41, 128, ACT_HOLD);
  data(LA, 41, S1, 126, 2);
  expect_dec(LA, ACT_DIRECT, 126, 0, 3'b000);
  idle(15);
  offer_kept(41, 128, ACT_DIRECT, 128, 0, 3'b000);
  idle(15);

  // a line copy overlapping the pending winner is its shadow
  tag = send(LA, KIND_DATA, 41, S1, 130, 4, 0, -1);
  expect_dec(LA, ACT_DIRECT, 130, 0, 3'b000);
  idle(4);
  data(LB, 41, S1, 131, 2);
  expect_dec(LB, ACT_SHADOW, 131, 0, 3'b000);
  data(LREC, 41, S1, 128, 3);
  expect_dec(LREC, ACT_SHADOW, 128, 0, 3'b100);
  idle(4);
  check_line(LA, tag, 0);
  idle(15);
  check_stat(41, 1, 134);
endtask

// Range releases: E moves to the range end and the next message has the gap flag.
task automatic test_range_release();
  bit [3:0] tag;
  data(LA, 42, S1, 10, 2);
  idle(15);
  data(LB, 42, S1, 20, 3);
  expect_dec(LB, ACT_HOLD, 20, 0, 3'b000);
  idle(15);
  release_expect(42, 20, ACT_DIRECT);
  check_stat(42, 1, 20);
  offer_kept(42, 20, ACT_DIRECT, 20, 0, 3'b001);
  idle(15);

  // not while a winner is pending
  tag = send(LA, KIND_DATA, 42, S1, 23, 2, 0, -1);
  expect_dec(LA, ACT_DIRECT, 23, 0, 3'b000);
  idle(4);
  data(LB, 42, S1, 30, 1);
  expect_dec(LB, ACT_HOLD, 30, 0, 3'b000);
  idle(6);
  release_expect(42, 30, ACT_HOLD);
  check_line(LA, tag, 0);
  idle(15);
  release_expect(42, 30, ACT_DIRECT);
  data(LR, 42, S1, 30, 2);
  expect_dec(LR, ACT_DIRECT, 30, 0, 3'b001);
  idle(15);
  offer_kept(42, 30, ACT_DISCARD);

  // a release whose end is already behind E
  release_expect(42, 31, ACT_DISCARD);
  check_stat(42, 1, 32);
endtask

// A held packet offered with its check open becomes the pending winner on the hold lane.
task automatic test_cand_open_check();
  bit [3:0] tag_a, tag_b;
  data(LA, 43, S1, 10, 2);
  idle(15);
  tag_a = send(LA, KIND_DATA, 43, S1, 12, 2, 0, -1);
  expect_dec(LA, ACT_DIRECT, 12, 0, 3'b000);
  idle(4);
  tag_b = send(LB, KIND_DATA, 43, S1, 14, 3, 0, -1);
  expect_dec(LB, ACT_HOLD, 14, 0, 3'b000);
  idle(4);
  check_line(LA, tag_a, 0);
  idle(15);
  offer_kept(43, 14, ACT_DIRECT, 14, 0, 3'b000);
  data(LR, 43, S1, 17, 1);
  expect_dec(LR, ACT_HOLD, 17, 0, 3'b000);
  idle(4);
  check_stat(43, 1, 17);
  if (stat_state[2] !== 1'b1) fail("released packet with its check open is not the pending winner");
  check_line(LB, tag_b, 0);
  expect_res(LB, 0);
  idle(15);
  offer_kept(43, 17, ACT_DIRECT, 17, 0, 3'b000);
  idle(15);

  // the same with a bad check: E returns, no lane check result on line B
  tag_a = send(LA, KIND_DATA, 43, S1, 18, 2, 0, -1);
  expect_dec(LA, ACT_DIRECT, 18, 0, 3'b000);
  idle(4);
  tag_b = send(LB, KIND_DATA, 43, S1, 20, 3, 0, -1);
  expect_dec(LB, ACT_HOLD, 20, 0, 3'b000);
  idle(4);
  check_line(LA, tag_a, 0);
  idle(15);
  offer_kept(43, 20, ACT_DIRECT, 20, 0, 3'b000);
  check_line(LB, tag_b, 1);
  expect_res(LB, 1);
  idle(15);
  check_stat(43, 1, 20);
  data(LR, 43, S1, 20, 3);
  expect_dec(LR, ACT_DIRECT, 20, 0, 3'b000);
  idle(15);
endtask

// A lane that cannot admit the rest of a packet hands it to hold.
task automatic test_divert();
  bit [3:0] tag;
  divert_t d;
  data(LA, 44, S1, 10, 2);
  idle(15);
  d.channel = 44;
  d.index = 2;
  divert_plan[LA].push_back(d);
  data(LA, 44, S1, 12, 5);
  expect_dec(LA, ACT_DIRECT, 12, 0, 3'b000);
  idle(15);
  check_stat(44, 1, 14);
  offer_kept(44, 14, ACT_DIRECT, 14, 2, 3'b000);
  idle(15);
  check_stat(44, 1, 17);

  // diverted while its check is open: the cancel covers only what was admitted
  d.index = 1;
  divert_plan[LB].push_back(d);
  tag = send(LB, KIND_DATA, 44, S1, 17, 4, 0, -1);
  expect_dec(LB, ACT_DIRECT, 17, 0, 3'b000);
  idle(6);
  check_stat(44, 1, 18);
  check_line(LB, tag, 1);
  expect_chk(LB, 1, 17, 18);
  idle(15);
  check_stat(44, 1, 17);

  // a diverted in-order copy that skipped messages
  d.index = 3;
  divert_plan[LR].push_back(d);
  data(LR, 44, S1, 15, 6);
  expect_dec(LR, ACT_DIRECT, 17, 2, 3'b000);
  idle(15);
  check_stat(44, 1, 18);
  offer_kept(44, 18, ACT_DIRECT, 18, 3, 3'b000);
  idle(15);
  check_stat(44, 1, 21);
endtask

// DIVERSION EPOCH
// Heartbeats behind E on lines R and recovery keep a header of the channel in stages 0 and
// 1, so a waiting diversion takes no write slot.
task automatic hold_slot(int ch, int cycles);
  for (int n = 0; n < cycles; n++) begin
    void'(send((n % 2 == 0) ? LR : LREC, KIND_HEARTBEAT, ch, S1, 1, 0, 0, 0));
    tick();
  end
endtask

function automatic void plan_divert(int line, int ch, int unsigned index);
  divert_t d;
  d.channel = ch[5:0];
  d.index = index;
  divert_plan[line].push_back(d);
endfunction

task automatic check_followed(int want);
  checks++;
  if (followed != want) fail($sformatf("%0d follow reports, expected %0d", followed, want));
endtask

// A diverted packet and the packets of its channel decided direct behind it on its lane.
task automatic test_divert_follow();
  data(LA, 51, S1, 90, 10);
  idle(15);

  // one follower
  plan_divert(LA, 51, 2);
  data(LA, 51, S1, 100, 5, 0, 0);
  expect_dec(LA, ACT_DIRECT, 100, 0, 3'b000, 0);
  tick();
  fork
    hold_slot(51, 12);
    begin
      idle(2);
      data(LA, 51, S1, 105, 2, 0, 0);
      expect_dec(LA, ACT_DIRECT, 105, 0, 3'b000, 0);
    end
  join
  idle(4);
  check_stat(51, 1, 102);
  check_followed(1);
  data(LA, 51, S1, 107, 2, 0, 0);
  expect_dec(LA, ACT_HOLD, 107, 0, 3'b000, 1);
  idle(15);
  offer_kept(51, 102, ACT_DIRECT, 102, 2, 3'b000);
  offer_kept(51, 105, ACT_DIRECT, 105, 0, 3'b000);
  offer_kept(51, 107, ACT_DIRECT, 107, 0, 3'b000);
  check_stat(51, 1, 109);

  // three followers, one of them with a skip
  plan_divert(LA, 51, 1);
  data(LA, 51, S1, 109, 3, 0, 0);
  expect_dec(LA, ACT_DIRECT, 109, 0, 3'b000, 1);
  tick();
  fork
    hold_slot(51, 18);
    begin
      idle(2);
      data(LA, 51, S1, 112, 2, 0, 0);
      expect_dec(LA, ACT_DIRECT, 112, 0, 3'b000, 1);
      idle(3);
      data(LA, 51, S1, 113, 4, 0, 0);
      expect_dec(LA, ACT_DIRECT, 114, 1, 3'b000, 1);
      idle(3);
      data(LA, 51, S1, 117, 1, 0, 0);
      expect_dec(LA, ACT_DIRECT, 117, 0, 3'b000, 1);
    end
  join
  idle(4);
  check_stat(51, 1, 110);
  check_followed(4);
  offer_kept(51, 110, ACT_DIRECT, 110, 1, 3'b000);
  offer_kept(51, 112, ACT_DIRECT, 112, 0, 3'b000);
  offer_kept(51, 114, ACT_DIRECT, 114, 1, 3'b000);
  offer_kept(51, 117, ACT_DIRECT, 117, 0, 3'b000);
  idle(15);
  check_stat(51, 1, 118);

  // the next packet carries the epoch back and runs as usual
  data(LA, 51, S1, 118, 2, 0, 0);
  expect_dec(LA, ACT_DIRECT, 118, 0, 3'b000, 0);
  idle(15);
  check_followed(4);
  check_stat(51, 1, 120);
endtask

// A follower that is the pending winner fails after the diversion wrote E. Its cancel is
// empty, and E stays at the diversion.
task automatic test_follow_cancel();
  bit [3:0] tag;
  data(LA, 52, S1, 90, 10);
  idle(15);
  plan_divert(LA, 52, 2);
  data(LA, 52, S1, 100, 5, 0, 0);
  expect_dec(LA, ACT_DIRECT, 100, 0, 3'b000, 0);
  idle(3);
  tag = send(LA, KIND_DATA, 52, S1, 105, 3, 0, -1);
  expect_dec(LA, ACT_DIRECT, 105, 0, 3'b000, 0);
  idle(15);
  check_stat(52, 1, 102);
  if (stat_state[2] !== 1'b1) fail("follower with its check open is not the pending winner");
  check_followed(1);
  check_line(LA, tag, 1);
  expect_chk(LA, 1, 105, 105);
  idle(15);
  check_stat(52, 1, 102);
  offer_kept(52, 102, ACT_DIRECT, 102, 2, 3'b000);
  check_stat(52, 1, 105);
  data(LA, 52, S1, 105, 3, 0, 0);
  expect_dec(LA, ACT_DIRECT, 105, 0, 3'b000, 1);
  idle(15);
  check_stat(52, 1, 108);
endtask

// Leading diversions whose reports are ignored. An ignored diversion keeps the epoch, so the
// lane follows the channel's next packet, and the arbiter takes that report as leading from
// the packet's skip.
task automatic test_divert_ignored();
  bit [3:0] tag;
  data(LA, 53, S1, 90, 10);
  idle(15);

  // the winner fails while its diversion waits for a slot: E returns to d
  plan_divert(LA, 53, 2);
  tag = send(LA, KIND_DATA, 53, S1, 100, 5, 0, -1);
  expect_dec(LA, ACT_DIRECT, 100, 0, 3'b000, 0);
  tick();
  fork
    hold_slot(53, 14);
    begin
      idle(8);
      check_line(LA, tag, 1);
      expect_chk(LA, 1, 100, 105);
    end
  join
  idle(6);
  check_stat(53, 1, 100);
  data(LA, 53, S1, 100, 5, 0, 0);
  expect_dec(LA, ACT_DIRECT, 100, 0, 3'b000, 0);
  idle(15);
  check_followed(1);
  check_stat(53, 1, 100);
  offer_kept(53, 100, ACT_DIRECT, 100, 0, 3'b000);
  idle(15);
  check_stat(53, 1, 105);

  // its own check failed with its header
  plan_divert(LA, 53, 1);
  data(LA, 53, S1, 105, 3, 1, 0);
  expect_dec(LA, ACT_DIRECT, 105, 0, 3'b000, 1);
  expect_chk(LA, 1, 105, 108);
  idle(15);
  check_stat(53, 1, 105);
  data(LA, 53, S1, 105, 3, 0, 0);
  expect_dec(LA, ACT_DIRECT, 105, 0, 3'b000, 1);
  idle(15);
  check_followed(2);
  check_stat(53, 1, 105);
  offer_kept(53, 105, ACT_DIRECT, 105, 0, 3'b000);
  idle(15);
  check_stat(53, 1, 108);

  // a packet decided after the bad check while the ignored diversion still waits
  plan_divert(LA, 53, 1);
  tag = send(LA, KIND_DATA, 53, S1, 108, 4, 0, -1);
  expect_dec(LA, ACT_DIRECT, 108, 0, 3'b000, 0);
  tick();
  fork
    hold_slot(53, 20);
    begin
      idle(5);
      check_line(LA, tag, 1);
      expect_chk(LA, 1, 108, 112);
      idle(3);
      data(LA, 53, S1, 108, 2, 0, 0);
      expect_dec(LA, ACT_DIRECT, 108, 0, 3'b000, 0);
    end
  join
  idle(6);
  check_followed(3);
  check_stat(53, 1, 108);
  offer_kept(53, 108, ACT_DIRECT, 108, 0, 3'b000);
  idle(15);
  check_stat(53, 1, 110);

  // the next packet carries the other epoch and runs as usual
  data(LA, 53, S1, 110, 2, 0, 0);
  expect_dec(LA, ACT_DIRECT, 110, 0, 3'b000, 1);
  idle(15);
  check_stat(53, 1, 112);
  check_followed(3);
endtask

// Channel resets clear the epoch, the lane marks and a diversion waiting for its slot.
task automatic test_divert_reset();
  data(LA, 54, S1, 90, 10);
  idle(15);
  plan_divert(LA, 54, 3);
  data(LA, 54, S1, 100, 5, 0, 0);
  expect_dec(LA, ACT_DIRECT, 100, 0, 3'b000, 0);
  idle(15);
  check_stat(54, 1, 103);
  channel_reset(54);
  tick();
  while (!(model.clear_q.size() > 0 && model.clear_q[0].due == cycle)) tick();
  data(LA, 54, S1, 500, 2, 0, 0);
  expect_dec(LA, ACT_DIRECT, 500, 0, 3'b010, 0);
  idle(15);
  check_stat(54, 1, 502);
  check_followed(0);

  // the reset completes while the diversion still waits for its slot
  plan_divert(LA, 54, 1);
  data(LA, 54, S1, 502, 4, 0, 0);
  expect_dec(LA, ACT_DIRECT, 502, 0, 3'b000, 0);
  idle(2);
  channel_reset(54);
  hold_slot(54, 40);
  idle(6);
  check_stat(54, 0);
  data(LA, 54, S1, 600, 2, 0, 0);
  expect_dec(LA, ACT_DIRECT, 600, 0, 3'b010, 0);
  idle(15);
  check_stat(54, 1, 602);
  check_followed(0);
endtask

// While a diversion waits for its slot, its lane may already be done with the packet. The
// channel's next packet on another line is held, and one on the same line follows.
task automatic test_divert_busy();
  data(LA, 56, S1, 90, 10);
  idle(15);
  lat_min = 1;
  lat_max = 1;
  plan_divert(LB, 56, 0);
  data(LB, 56, S1, 100, 1, 0, 0);
  expect_dec(LB, ACT_DIRECT, 100, 0, 3'b000, 0);
  tick();
  fork
    hold_slot(56, 16);
    begin
      idle(7);
      checks++;
      if (model.in_lanes[56] != 0) fail("diverted packet not done before the next header");
      data(LA, 56, S1, 100, 4, 0, 0);
      expect_dec(LA, ACT_HOLD, 100, 0, 3'b000, 0);
    end
  join
  idle(6);
  check_stat(56, 1, 100);
  offer_kept(56, 100, ACT_DIRECT, 100, 0, 3'b000);
  offer_kept(56, 100, ACT_DISCARD);
  idle(15);
  check_stat(56, 1, 104);

  // the same line goes direct and follows
  plan_divert(LB, 56, 1);
  data(LB, 56, S1, 104, 3, 0, 0);
  expect_dec(LB, ACT_DIRECT, 104, 0, 3'b000, 1);
  tick();
  fork
    hold_slot(56, 16);
    begin
      idle(6);
      data(LB, 56, S1, 107, 2, 0, 0);
      expect_dec(LB, ACT_DIRECT, 107, 0, 3'b000, 1);
    end
  join
  idle(6);
  check_followed(1);
  check_stat(56, 1, 105);
  offer_kept(56, 105, ACT_DIRECT, 105, 1, 3'b000);
  offer_kept(56, 107, ACT_DIRECT, 107, 0, 3'b000);
  idle(15);
  check_stat(56, 1, 109);
  lat_min = 3;
  lat_max = 8;
endtask

// A heartbeat beyond E while a diversion of its channel waits for the slot is held with
// count 0. The rest of the diverted packet goes on from where its lane stopped, so it carries
// no gap flag, and the span up to the heartbeat is left to hold as a range.
task automatic test_divert_heartbeat();
  data(LA, 58, S1, 90, 10);
  idle(15);
  plan_divert(LA, 58, 2);
  data(LA, 58, S1, 100, 5, 0, 0);
  expect_dec(LA, ACT_DIRECT, 100, 0, 3'b000, 0);
  tick();
  fork
    hold_slot(58, 12);
    begin
      idle(4);
      void'(send(LB, KIND_HEARTBEAT, 58, S1, 110, 0, 0, 0));
      expect_dec(LB, ACT_HOLD, 110, 0, 3'b000);
    end
  join
  idle(6);
  check_stat(58, 1, 102);
  offer_kept(58, 102, ACT_DIRECT, 102, 2, 3'b000);
  idle(15);
  check_stat(58, 1, 105);
  data(LA, 58, S1, 110, 2, 0, 0);
  expect_dec(LA, ACT_HOLD, 110, 0, 3'b000, 1);
  idle(15);
  release_expect(58, 110, ACT_DIRECT);
  offer_kept(58, 110, ACT_DISCARD, 0, -1, -1, 0, 0);
  offer_kept(58, 110, ACT_DIRECT, 110, 0, 3'b001);
  idle(15);
  check_stat(58, 1, 112);
endtask

// The gap-pending bit at a diversion's write of E. A heartbeat decided while the packet is in
// lane A is held, so it cannot move E past the diversion. The write clears the bit because the
// lane delivered part of the packet. A packet diverted before its first message keeps the gap
// flag its decision carried.
task automatic test_divert_gap();
  bit [3:0] tag;
  data(LA, 57, S1, 90, 10);
  idle(15);
  plan_divert(LA, 57, 2);
  data(LA, 57, S1, 100, 5, 0, 0);
  expect_dec(LA, ACT_DIRECT, 100, 0, 3'b000, 0);
  tick();
  tag = send(LB, KIND_HEARTBEAT, 57, S1, 120, 0, 0, -1);
  expect_dec(LB, ACT_HOLD, 120, 0, 3'b000);
  idle(15);
  check_stat(57, 1, 102);
  check_line(LB, tag, 1);
  idle(4);
  check_stat(57, 1, 102);
  offer_kept(57, 102, ACT_DIRECT, 102, 2, 3'b000);
  idle(15);
  check_stat(57, 1, 105);

  // the same heartbeat with a good check bounds a range after the rest is delivered
  plan_divert(LA, 57, 3);
  data(LA, 57, S1, 105, 5, 0, 0);
  expect_dec(LA, ACT_DIRECT, 105, 0, 3'b000, 1);
  tick();
  tag = send(LB, KIND_HEARTBEAT, 57, S1, 120, 0, 0, -1);
  expect_dec(LB, ACT_HOLD, 120, 0, 3'b000);
  idle(15);
  check_stat(57, 1, 108);
  check_line(LB, tag, 0);
  idle(4);
  check_stat(57, 1, 108);
  offer_kept(57, 108, ACT_DIRECT, 108, 3, 3'b000);
  idle(15);
  check_stat(57, 1, 110);
  release_expect(57, 120, ACT_DIRECT);
  offer_kept(57, 120, ACT_DISCARD, 0, -1, -1, 0, 0);
  check_stat(57, 1, 120);

  // diverted at its first message not skipped, after a release up to a held heartbeat
  void'(send(LB, KIND_HEARTBEAT, 57, S1, 130, 0, 0, 0));
  expect_dec(LB, ACT_HOLD, 130, 0, 3'b000);
  idle(15);
  check_stat(57, 1, 120);
  release_expect(57, 130, ACT_DIRECT);
  offer_kept(57, 130, ACT_DISCARD, 0, -1, -1, 0, 0);
  check_stat(57, 1, 130);
  plan_divert(LA, 57, 2);
  data(LA, 57, S1, 128, 5, 0, 0);
  expect_dec(LA, ACT_DIRECT, 130, 2, 3'b001, 0);
  idle(15);
  check_stat(57, 1, 130);
  offer_kept(57, 130, ACT_DIRECT, 130, 2, 3'b001);
  idle(15);
  check_stat(57, 1, 133);
endtask

// Line headers of the channel every other cycle keep it in stage 0 or 1, so a waiting
// diversion takes no write slot while the cycles between stay free for candidates.
task automatic hold_slot_sparse(int ch, int cycles);
  for (int n = 0; n < cycles; n++) begin
    if (n % 2 == 0) void'(send((n % 4 == 0) ? LR : LREC, KIND_HEARTBEAT, ch, S1, 1, 0, 0, 0));
    tick();
  end
endtask

// Candidates of a channel whose packet may still move E back. A release and a held heartbeat
// are answered HOLD while a packet of the channel is in a line lane, and every candidate is
// answered HOLD while a diversion of the channel waits for its slot. The released span opens
// again once the rest of the diverted packet is delivered.
task automatic test_release_divert();
  data(LA, 59, S1, 90, 10);
  idle(15);
  data(LB, 59, S1, 110, 2);
  expect_dec(LB, ACT_HOLD, 110, 0, 3'b000);
  idle(4);
  void'(send(LR, KIND_HEARTBEAT, 59, S1, 115, 0, 0, 0));
  expect_dec(LR, ACT_HOLD, 115, 0, 3'b000);
  idle(15);

  // a packet in lane A, reported and not diverted
  lat_min = 40;
  lat_max = 40;
  data(LA, 59, S1, 100, 5, 0, 0);
  expect_dec(LA, ACT_DIRECT, 100, 0, 3'b000, 0);
  idle(8);
  release_expect(59, 110, ACT_HOLD);
  offer_kept(59, 115, ACT_HOLD, 0, -1, -1, 0, 0);
  check_stat(59, 1, 105, 1);
  idle(40);
  lat_min = 3;
  lat_max = 8;
  check_stat(59, 1, 105, 0);
  release_expect(59, 110, ACT_DIRECT);
  offer_kept(59, 110, ACT_DIRECT, 110, 0, 3'b001);
  idle(15);
  check_stat(59, 1, 112);

  // a diversion waiting for its slot after its lane is done
  data(LB, 59, S1, 120, 2);
  expect_dec(LB, ACT_HOLD, 120, 0, 3'b000);
  idle(15);
  lat_min = 1;
  lat_max = 1;
  plan_divert(LA, 59, 2);
  data(LA, 59, S1, 112, 5, 0, 0);
  expect_dec(LA, ACT_DIRECT, 112, 0, 3'b000, 0);
  tick();
  fork
    hold_slot_sparse(59, 44);
    begin
      idle(7);
      checks++;
      if (model.in_lanes[59] != 0) fail("diverted packet not done before the candidates");
      release_expect(59, 120, ACT_HOLD);
      offer_kept(59, 115, ACT_HOLD, 0, -1, -1, 0, 0);
      offer_kept(59, 120, ACT_HOLD);
    end
  join
  lat_min = 3;
  lat_max = 8;
  idle(6);
  check_stat(59, 1, 114);
  offer_kept(59, 114, ACT_DIRECT, 114, 2, 3'b000);
  idle(15);
  check_stat(59, 1, 117);
  offer_kept(59, 115, ACT_DISCARD, 0, -1, -1, 0, 0);
  release_expect(59, 120, ACT_DIRECT);
  offer_kept(59, 120, ACT_DIRECT, 120, 0, 3'b001);
  idle(15);
  check_stat(59, 1, 122);
endtask

// A shadow offered with its check open counts DUPLICATE once both checks are good.
task automatic check_duplicates(int from, int want);
  idle(3);
  checks++;
  if (duplicates_seen - from != want)
    fail($sformatf("%0d duplicates counted, expected %0d", duplicates_seen - from, want));
endtask

task automatic shadow_open(int ch, longint unsigned seq, bit winner_first, bit shadow_bad);
  bit [3:0] tag_held, tag_winner;
  int from;
  tag_held = send(LB, KIND_DATA, ch, S1, seq + 4, 2, 0, -1);
  expect_dec(LB, ACT_HOLD, seq + 4, 0, 3'b000);
  idle(4);
  tag_winner = send(LA, KIND_DATA, ch, S1, seq, 6, 0, -1);
  expect_dec(LA, ACT_DIRECT, seq, 0, 3'b000);
  idle(4);
  from = duplicates_seen;
  offer(ch, kept_handle(ch, seq + 4), seq + 4, 2, 0, 0);
  expect_grant(ACT_SHADOW);
  wait_slot0();
  idle(4);
  if (winner_first) begin
    check_line(LA, tag_winner, 0);
    check_duplicates(from, 0);
    check_line(LB, tag_held, shadow_bad);
  end else begin
    check_line(LB, tag_held, shadow_bad);
    check_duplicates(from, 0);
    check_line(LA, tag_winner, 0);
  end
  check_duplicates(from, shadow_bad ? 0 : 1);
  idle(15);
endtask

task automatic test_shadow_count();
  bit [3:0] tag_held, tag_winner;
  data(LA, 57, S1, 90, 10);
  idle(15);
  shadow_open(57, 100, 1, 1);
  shadow_open(57, 106, 1, 0);
  shadow_open(57, 112, 0, 0);
  shadow_open(57, 118, 0, 1);
  check_stat(57, 1, 124);

  // an offer with hold_cand_good 0 whose check was already applied is held, not shadowed
  tag_held = send(LB, KIND_DATA, 57, S1, 128, 2, 0, -1);
  expect_dec(LB, ACT_HOLD, 128, 0, 3'b000);
  idle(4);
  tag_winner = send(LA, KIND_DATA, 57, S1, 124, 6, 0, -1);
  expect_dec(LA, ACT_DIRECT, 124, 0, 3'b000);
  idle(4);
  check_line(LB, tag_held, 0);
  idle(4);
  offer(57, kept_handle(57, 128), 128, 2, 0, 0);
  expect_grant(ACT_HOLD);
  wait_slot0();
  idle(4);
  check_line(LA, tag_winner, 0);
  idle(6);
  offer_kept(57, 128, ACT_DISCARD);
  check_stat(57, 1, 130);
endtask

// The session read port shows the old session while a switch drains.
task automatic check_session(int ch, bit [79:0] want);
  session_random = 0;
  sess_rd_channel = ch[5:0];
  tick();
  tick();
  checks++;
  if (sess_rd_session !== want)
    fail($sformatf("channel %0d: session read %h, expected %h", ch, sess_rd_session, want));
  session_random = 1;
endtask

task automatic test_session_read();
  bit [3:0] tag;
  data(LA, 55, S1, 10, 2);
  idle(15);
  check_session(55, S1);
  data(LB, 55, S1, 20, 2);
  expect_dec(LB, ACT_HOLD, 20, 0, 3'b000);
  idle(4);
  tag = send(LA, KIND_DATA, 55, S2, 1, 3, 0, -1);
  expect_dec(LA, ACT_HOLD, 1, 0, 3'b010);
  idle(15);
  check_session(55, S1);
  check_line(LA, tag, 0);
  idle(4);
  check_session(55, S1);
  release_expect(55, 20, ACT_DIRECT);
  check_session(55, S1);
  offer_kept(55, 20, ACT_DIRECT, 20, 0, 3'b001);
  idle(15);
  check_session(55, S1);
  session_start(55, 1);
  check_session(55, S2);
  idle(15);
  check_stat(55, 1, 4);
endtask

// A rebuilt header and a hold candidate waiting in the same free cycles take turns.
task automatic test_fix_alternate();
  data(LA, 45, S1, 100, 2);
  idle(15);

  // the rebuilt header wins the first free cycle both wait in
  for (int n = 0; n < 2; n++) begin
    fix_send(45, S1, 102 + 2 * n, 2);
    offer(46, 10'(900 + n), 5, 1);
    expect_grant(ACT_DISCARD);
  end
  tick();

  // line headers fill the next three cycles, then the candidate goes first
  data(LA, 47, S1, 10, 1, 0, 0);
  tick();
  data(LB, 48, S1, 10, 1, 0, 0);
  tick();
  data(LR, 48, S1, 11, 1, 0, 0);
  tick();
  wait_slot0();
  idle(15);
  checks++;
  if (fix_taken != 2 || cand_taken != 2)
    fail($sformatf("%0d rebuilt headers and %0d candidates taken, expected 2 each", fix_taken,
                   cand_taken));
  if (contended_fix != 1 || contended_cand != 1)
    fail($sformatf("free cycles with both waiting went %0d times to the rebuilt header and %0d times to the candidate, expected 1 and 1",
                   contended_fix, contended_cand));
  check_stat(45, 1, 106);
endtask

// A switch with held packets: wait, commit on the first good check, drain, start.
task automatic test_session_hold();
  bit [3:0] tag, tag_b;
  data(LA, 47, S1, 10, 2);
  idle(15);
  data(LB, 47, S1, 20, 2);
  expect_dec(LB, ACT_HOLD, 20, 0, 3'b000);
  idle(4);

  // wait: the new session is held, a third one is dropped, the old one still goes direct
  tag = send(LA, KIND_DATA, 47, S2, 1, 3, 0, -1);
  expect_dec(LA, ACT_HOLD, 1, 0, 3'b010);
  idle(4);
  tag_b = send(LB, KIND_DATA, 47, S2, 4, 2, 0, -1);
  expect_dec(LB, ACT_HOLD, 4, 0, 3'b010);
  data(LR, 47, S3, 7, 1);
  expect_dec(LR, ACT_DISCARD);
  idle(4);
  data(LR, 47, S1, 12, 2);
  expect_dec(LR, ACT_DIRECT, 12, 0, 3'b000);
  idle(15);

  // commit on the first good check: the old session is previous now
  check_line(LA, tag, 0);
  idle(2);
  check_line(LB, tag_b, 0);
  idle(2);
  data(LR, 47, S1, 14, 2);
  expect_dec(LR, ACT_DISCARD);
  data(LREC, 47, S2, 6, 2);
  expect_dec(LREC, ACT_HOLD, 6, 0, 3'b110);
  idle(15);
  check_stat(47, 1, 14);

  // drain: the old range is released, the old held packet follows
  release_expect(47, 20, ACT_DIRECT);
  offer_kept(47, 20, ACT_DIRECT, 20, 0, 3'b001);
  idle(15);

  // start, then the rest of the new session in order
  session_start(47, 1);
  idle(15);
  check_stat(47, 1, 4);
  offer_kept(47, 4, ACT_DIRECT, 4, 0, 3'b000);
  idle(15);
  offer_kept(47, 6, ACT_DIRECT, 6, 0, 3'b100);
  idle(15);
  check_stat(47, 1, 8);

  // every new-session packet fails: the spare slot is dropped, another session can wait
  data(LA, 48, S1, 10, 2);
  idle(15);
  data(LA, 48, S2, 1, 1, 1);
  expect_dec(LA, ACT_HOLD, 1, 0, 3'b010);
  idle(15);
  data(LB, 48, S3, 1, 1);
  expect_dec(LB, ACT_HOLD, 1, 0, 3'b010);
  idle(15);
  session_start(48, 1);
  idle(15);
  check_stat(48, 1, 2);
endtask

// Heartbeats and end-of-session packets beyond E are held with count 0 while the channel
// holds packets.
task automatic test_heartbeat_hold();
  data(LA, 40, S1, 10, 2);
  idle(15);
  data(LA, 40, S1, 20, 2);
  expect_dec(LA, ACT_HOLD, 20, 0, 3'b000);
  idle(6);
  void'(send(LB, KIND_HEARTBEAT, 40, S1, 30, 0));
  expect_dec(LB, ACT_HOLD, 30, 0, 3'b000);
  idle(4);
  void'(send(LR, KIND_EOS, 40, S1, 35, 16'hFFFF));
  expect_dec(LR, ACT_HOLD, 35, 0, 3'b000);
  idle(15);
  release_expect(40, 20, ACT_DIRECT);
  offer_kept(40, 20, ACT_DIRECT, 20, 0, 3'b001);
  idle(15);
  release_expect(40, 30, ACT_DIRECT);
  offer_kept(40, 30, ACT_DISCARD);
  release_expect(40, 35, ACT_DIRECT);
  offer_kept(40, 35, ACT_DISCARD);
  idle(15);
  check_stat(40, 1, 35);

  // a HOLD of the channel in stage 2 and in stage 1
  data(LA, 40, S1, 50, 1);
  expect_dec(LA, ACT_HOLD, 50, 0, 3'b000);
  tick();
  void'(send(LB, KIND_HEARTBEAT, 40, S1, 60, 0));
  expect_dec(LB, ACT_HOLD, 60, 0, 3'b000);
  idle(6);
  data(LR, 40, S1, 70, 1);
  void'(send(LREC, KIND_HEARTBEAT, 40, S1, 80, 0));
  expect_dec(LR, ACT_HOLD, 70, 0, 3'b000);
  expect_dec(LREC, ACT_HOLD, 80, 0, 3'b100);
  idle(15);

  // hold_chan_busy alone
  data(LA, 39, S1, 10, 2);
  idle(15);
  model.busy_force[39] = 1'b1;
  idle(2);
  void'(send(LB, KIND_HEARTBEAT, 39, S1, 30, 0));
  expect_dec(LB, ACT_HOLD, 30, 0, 3'b000);
  idle(15);
  model.busy_force[39] = 1'b0;
  release_expect(39, 30, ACT_DIRECT);
  offer_kept(39, 30, ACT_DISCARD);
  idle(2);
  void'(send(LR, KIND_HEARTBEAT, 39, S1, 40, 0));
  expect_dec(LR, ACT_HOLD, 40, 0, 3'b000);
  idle(15);
  release_expect(39, 40, ACT_DIRECT);
  offer_kept(39, 40, ACT_DISCARD, 0, -1, -1, 0, 0);
  check_stat(39, 1, 40);
endtask

// A source without a ready handle gets DISCARD and counts HOLD_DROP.
task automatic test_no_handle();
  model.hdl_off[LA] = 1;
  model.hdl_off[LB] = 1;
  idle(4);
  data(LA, 49, S1, 10, 2);
  expect_dec(LA, ACT_DISCARD);
  idle(4);
  data(LR, 49, S1, 10, 2);
  expect_dec(LR, ACT_DIRECT, 10, 0, 3'b010);
  idle(15);
  data(LB, 49, S1, 20, 2);
  expect_dec(LB, ACT_DISCARD);
  idle(4);
  data(LA, 49, S1, 12, 2);
  expect_dec(LA, ACT_DISCARD);
  idle(4);
  // a heartbeat without a handle cannot be held and changes nothing
  void'(send(LA, KIND_HEARTBEAT, 49, S1, 16, 0));
  expect_dec(LA, ACT_DISCARD);
  idle(15);
  check_stat(49, 1, 12);

  // a rebuilt header waits for its handle
  model.hdl_off[FIX] = 1;
  idle(2);
  fix_send(49, S1, 12, 2);
  idle(10);
  checks++;
  if (fix_q.size() != 1) fail("rebuilt header taken without a ready handle");
  model.hdl_off[FIX] = 0;
  wait_slot0();
  idle(15);
  model.hdl_off[LA] = 0;
  model.hdl_off[LB] = 0;
  idle(4);
  data(LB, 49, S1, 14, 2);
  expect_dec(LB, ACT_DIRECT, 14, 0, 3'b000);
  idle(15);
  check_stat(49, 1, 16);
endtask

// A channel with 255 packets in the lanes holds the next one.
task automatic test_lane_limit();
  lane_stop[LA] = 1;
  for (int n = 0; n < 255; n++) begin
    data(LA, 50, S1, 1000 + n, 1, 0, 0);
    idle(3);
  end
  idle(4);
  check_stat(50, 1, 1255);
  data(LA, 50, S1, 1255, 1, 0, 0);
  expect_dec(LA, ACT_HOLD, 1255, 0, 3'b000);
  idle(15);
  offer_kept(50, 1255, ACT_HOLD);
  lane_stop[LA] = 0;
  idle(300);
  offer_kept(50, 1255, ACT_DIRECT, 1255, 0, 3'b000);
  idle(15);
  check_stat(50, 1, 1256);
endtask

// SHADOWS OF EVERY WINNER AND PROMOTION
// A first packet fails while its shadow's check is open. The shadow is promoted: E stays at
// the packet end, the channel's headers and offers wait, and the shadow is granted as the
// first packet once its check passes.
task automatic test_promote();
  bit [3:0] tag_winner, tag_shadow;
  tag_winner = send(LA, KIND_DATA, 21, S1, 100, 5, 0, -1);
  expect_dec(LA, ACT_DIRECT, 100, 0, 3'b010);
  idle(3);
  tag_shadow = send(LB, KIND_DATA, 21, S1, 100, 5, 0, -1);
  expect_dec(LB, ACT_SHADOW, 100, 0, 3'b000);
  idle(3);
  data(LR, 21, S1, 107, 2);
  expect_dec(LR, ACT_HOLD, 107, 0, 3'b000);
  idle(6);
  expect_chk(LA, 1, 100, 105);
  check_line(LA, tag_winner, 1);
  idle(6);
  check_stat(21, 1, 105);

  // headers during the promotion
  data(LA, 21, S1, 105, 2);
  expect_dec(LA, ACT_HOLD, 105, 0, 3'b000);
  data(LREC, 21, S2, 1, 1);
  expect_dec(LREC, ACT_HOLD, 1, 0, 3'b110);
  idle(4);
  void'(send(LR, KIND_HEARTBEAT, 21, S1, 120, 0));
  expect_dec(LR, ACT_DISCARD);
  idle(6);
  check_stat(21, 1, 105);

  // offers wait for the open shadow
  offer_kept(21, 100, ACT_HOLD);
  offer_kept(21, 107, ACT_HOLD);
  check_line(LB, tag_shadow, 0);
  idle(4);
  offer_kept(21, 100, ACT_DIRECT, 100, 0, 3'b010);
  idle(15);
  check_stat(21, 1, 105);
  offer_kept(21, 105, ACT_DIRECT, 105, 0, 3'b000);
  offer_kept(21, 107, ACT_DIRECT, 107, 0, 3'b000);
  idle(15);
  check_stat(21, 1, 109);

  // the new session waited behind the promotion and starts after the old one drained
  session_start(21, 1, 1);
  idle(15);
  check_stat(21, 1, 2);
endtask

// A shadow of a first packet that passes is freed, and counts DUPLICATE once at the later of
// the two good checks, or never when its own check fails.
task automatic first_shadow(int ch, bit winner_first, bit shadow_bad);
  bit [3:0] tag_winner, tag_shadow;
  int from;
  tag_winner = send(LA, KIND_DATA, ch, S1, 200, 4, 0, -1);
  expect_dec(LA, ACT_DIRECT, 200, 0, 3'b010);
  idle(3);
  tag_shadow = send(LB, KIND_DATA, ch, S1, 201, 3, 0, -1);
  expect_dec(LB, ACT_SHADOW, 201, 0, 3'b000);
  idle(4);
  from = duplicates_seen;
  if (winner_first) begin
    check_line(LA, tag_winner, 0);
    check_duplicates(from, 0);
    check_line(LB, tag_shadow, shadow_bad);
  end else begin
    check_line(LB, tag_shadow, shadow_bad);
    check_duplicates(from, 0);
    check_line(LA, tag_winner, 0);
  end
  check_duplicates(from, shadow_bad ? 0 : 1);
  idle(15);
  check_stat(ch, 1, 204);
  checks++;
  if (kept_index(ch, 201) >= 0) fail($sformatf("ch %0d: shadow of a good first packet still kept", ch));
endtask

task automatic test_first_shadow();
  bit [3:0] tag_winner;
  first_shadow(22, 1, 0);
  first_shadow(23, 0, 0);
  first_shadow(24, 1, 1);
  first_shadow(25, 0, 1);

  // A copy below a pending first packet does not overlap [s, s + c) and is a duplicate,
  // whatever E the channel had before it.
  tag_winner = send(LA, KIND_DATA, 20, S1, 200, 4, 0, -1);
  expect_dec(LA, ACT_DIRECT, 200, 0, 3'b010);
  idle(3);
  data(LB, 20, S1, 100, 2);
  expect_dec(LB, ACT_DISCARD);
  data(LR, 20, S1, 198, 3);
  expect_dec(LR, ACT_SHADOW, 198, 0, 3'b000);
  idle(4);
  check_line(LA, tag_winner, 0);
  idle(15);
  check_stat(20, 1, 204);

  // the same in the cycle after the first packet, after a channel reset, with the copy's own
  // check in its header's cycle
  channel_reset(20);
  idle(20);
  check_stat(20, 0);
  tag_winner = send(LB, KIND_DATA, 20, S1, 215, 2, 0, -1);
  expect_dec(LB, ACT_DIRECT, 215, 0, 3'b010);
  tick();
  data(LREC, 20, S1, 202, 4, 0, 0);
  expect_dec(LREC, ACT_DISCARD);
  idle(4);
  check_line(LB, tag_winner, 0);
  idle(15);
  check_stat(20, 1, 217);
endtask

// A heartbeat beyond E is held and moves nothing, so copies of the messages before it are
// decided against E as if it had not come: delivered direct after a bad and after a good
// heartbeat check, and a copy whose own check fails counts nothing.
task automatic test_beat_span();
  bit [3:0] tag_beat;
  int from;
  data(LA, 26, S1, 300, 5);
  expect_dec(LA, ACT_DIRECT, 300, 0, 3'b010);
  idle(15);
  tag_beat = send(LA, KIND_HEARTBEAT, 26, S1, 310, 0, 0, -1);
  expect_dec(LA, ACT_HOLD, 310, 0, 3'b000);
  idle(3);
  data(LB, 26, S1, 305, 3);
  expect_dec(LB, ACT_DIRECT, 305, 0, 3'b000);
  idle(6);
  check_stat(26, 1, 308);
  expect_res(LA, 1);
  check_line(LA, tag_beat, 1);
  idle(4);
  check_stat(26, 1, 308);
  checks++;
  if (kept_index(26, 310) >= 0) fail("failed heartbeat still kept");

  // good heartbeat check, then the range up to it released
  tag_beat = send(LA, KIND_HEARTBEAT, 26, S1, 320, 0, 0, -1);
  expect_dec(LA, ACT_HOLD, 320, 0, 3'b000);
  idle(3);
  data(LB, 26, S1, 308, 4);
  expect_dec(LB, ACT_DIRECT, 308, 0, 3'b000);
  idle(6);
  check_line(LA, tag_beat, 0);
  idle(15);
  release_expect(26, 320, ACT_DIRECT);
  from = duplicates_seen;
  offer_kept(26, 320, ACT_DISCARD, 0, -1, -1, 0, 0);
  check_duplicates(from, 0);
  check_stat(26, 1, 320);

  // the copy's own check fails, and a later copy fills its place
  tag_beat = send(LA, KIND_HEARTBEAT, 26, S1, 330, 0, 0, -1);
  expect_dec(LA, ACT_HOLD, 330, 0, 3'b000);
  idle(3);
  from = duplicates_seen;
  data(LB, 26, S1, 320, 2, 1, 2);
  expect_dec(LB, ACT_DIRECT, 320, 0, 3'b001);
  idle(15);
  check_line(LA, tag_beat, 0);
  idle(6);
  check_duplicates(from, 0);
  check_stat(26, 1, 320);
  data(LR, 26, S1, 320, 10);
  expect_dec(LR, ACT_DIRECT, 320, 0, 3'b001);
  idle(15);
  offer_kept(26, 330, ACT_DISCARD, 0, -1, -1, 0, 0);
  check_stat(26, 1, 330);

  // a rebuilt copy of the span
  tag_beat = send(LA, KIND_HEARTBEAT, 26, S1, 340, 0, 0, -1);
  expect_dec(LA, ACT_HOLD, 340, 0, 3'b000);
  idle(3);
  fix_send(26, S1, 330, 2);
  expect_fix(ACT_DIRECT, 330, 0, 3'b100);
  wait_slot0();
  idle(6);
  check_line(LA, tag_beat, 1);
  idle(15);
  check_stat(26, 1, 332);
endtask

// Promoted shadows that fail before a grant. While one shadow is open the promotion goes on,
// and once a shadow has passed it is certain. When every shadow fails the channel has no state
// again, its held packets are discarded and the next line packet is a first packet.
// An offer that hold made before it saw a promoted shadow pass, or before it saw the bad
// check that starts a promotion, is answered HOLD: in the cycle of that check (when 0), in
// the next one (1), or while it waits on the port through a quiesce (2). The shadow is then
// granted first, and the packet above it after it.
task automatic promote_stale(int ch, int when, bit start);
  bit [3:0] tag_winner, tag_b;
  tag_winner = send(LA, KIND_DATA, ch, S1, 300, 5, 0, -1);
  expect_dec(LA, ACT_DIRECT, 300, 0, 3'b010);
  idle(3);
  tag_b = send(LB, KIND_DATA, ch, S1, 300, 5, 0, -1);
  expect_dec(LB, ACT_SHADOW, 300, 0, 3'b000);
  idle(3);
  data(LR, ch, S1, 305, 2);
  expect_dec(LR, ACT_HOLD, 305, 0, 3'b000);
  idle(6);
  if (start) begin
    check_line(LB, tag_b, 0);
  end else begin
    expect_chk(LA, 1, 300, 305);
    check_line(LA, tag_winner, 1);
  end
  idle(6);

  if (when == 2) begin
    quiesce_next = 1;
    idle(2);
    offer(ch, kept_handle(ch, 305), 305, 2);
    idle(2);
  end else if (when == 0) begin
    offer(ch, kept_handle(ch, 305), 305, 2);
  end
  if (start) begin
    expect_chk(LA, 1, 300, 305);
    check_line(LA, tag_winner, 1);
  end else begin
    check_line(LB, tag_b, 0);
  end
  tick();
  if (when == 1) offer(ch, kept_handle(ch, 305), 305, 2);
  if (when == 2) begin
    idle(4);
    quiesce_next = 0;
  end
  expect_grant(ACT_HOLD);
  wait_slot0();
  idle(6);
  check_stat(ch, 1, 305);

  offer_kept(ch, 300, ACT_DIRECT, 300, 0, 3'b010);
  idle(15);
  offer_kept(ch, 305, ACT_DIRECT, 305, 0, 3'b000);
  idle(15);
  check_stat(ch, 1, 307);
endtask

task automatic test_promote_stale();
  for (int when = 0; when < 3; when++) begin
    promote_stale(32 + when, when, 0);
    promote_stale(35 + when, when, 1);
  end
endtask

task automatic test_promote_next();
  bit [3:0] tag_winner, tag_b, tag_r;
  tag_winner = send(LA, KIND_DATA, 27, S1, 400, 5, 0, -1);
  expect_dec(LA, ACT_DIRECT, 400, 0, 3'b010);
  idle(3);
  tag_b = send(LB, KIND_DATA, 27, S1, 400, 5, 0, -1);
  expect_dec(LB, ACT_SHADOW, 400, 0, 3'b000);
  tag_r = send(LR, KIND_DATA, 27, S1, 401, 4, 0, -1);
  expect_dec(LR, ACT_SHADOW, 401, 0, 3'b000);
  idle(6);
  expect_chk(LA, 1, 400, 405);
  check_line(LA, tag_winner, 1);
  idle(6);
  check_line(LB, tag_b, 1);
  idle(6);
  check_stat(27, 1, 405);
  offer_kept(27, 401, ACT_HOLD);
  check_line(LR, tag_r, 0);
  idle(4);
  offer_kept(27, 401, ACT_DIRECT, 401, 0, 3'b010);
  idle(15);
  check_stat(27, 1, 405);

  // every promoted shadow fails
  tag_winner = send(LA, KIND_DATA, 28, S1, 500, 3, 0, -1);
  expect_dec(LA, ACT_DIRECT, 500, 0, 3'b010);
  idle(3);
  tag_b = send(LB, KIND_DATA, 28, S1, 500, 3, 0, -1);
  expect_dec(LB, ACT_SHADOW, 500, 0, 3'b000);
  data(LR, 28, S1, 505, 1);
  expect_dec(LR, ACT_HOLD, 505, 0, 3'b000);
  idle(6);
  expect_chk(LA, 1, 500, 503);
  check_line(LA, tag_winner, 1);
  idle(6);
  check_stat(28, 1, 503);
  check_line(LB, tag_b, 1);
  idle(6);
  check_stat(28, 0);
  offer_kept(28, 505, ACT_DISCARD);
  data(LA, 28, S1, 510, 2);
  expect_dec(LA, ACT_DIRECT, 510, 0, 3'b010);
  idle(15);
  check_stat(28, 1, 512);

  // a shadow that passed before the bad check, and an open one that fails after it
  tag_winner = send(LA, KIND_DATA, 29, S1, 600, 4, 0, -1);
  expect_dec(LA, ACT_DIRECT, 600, 0, 3'b010);
  idle(3);
  data(LB, 29, S1, 600, 4);
  expect_dec(LB, ACT_SHADOW, 600, 0, 3'b000);
  tag_r = send(LR, KIND_DATA, 29, S1, 602, 2, 0, -1);
  expect_dec(LR, ACT_SHADOW, 602, 0, 3'b000);
  idle(6);
  expect_chk(LA, 1, 600, 604);
  check_line(LA, tag_winner, 1);
  idle(6);
  check_line(LR, tag_r, 1);
  idle(6);
  check_stat(29, 1, 604);
  offer_kept(29, 600, ACT_DIRECT, 600, 0, 3'b010);
  idle(15);
  check_stat(29, 1, 604);
endtask

// A heartbeat or end-of-session packet beyond E is held while a packet of the channel is in a
// line lane, even with no winner pending and nothing held, and moves E once the lanes are empty.
task automatic test_beat_lane();
  data(LA, 31, S1, 90, 10);
  expect_dec(LA, ACT_DIRECT, 90, 0, 3'b010);
  idle(15);
  lat_min = 40;
  lat_max = 40;
  data(LA, 31, S1, 100, 5, 0, 0);
  expect_dec(LA, ACT_DIRECT, 100, 0, 3'b000);
  idle(8);
  void'(send(LB, KIND_HEARTBEAT, 31, S1, 110, 0, 0, 0));
  expect_dec(LB, ACT_HOLD, 110, 0, 3'b000);
  check_stat(31, 1, 105, 1);
  idle(40);
  check_stat(31, 1, 105, 0);
  release_expect(31, 110, ACT_DIRECT);
  offer_kept(31, 110, ACT_DISCARD, 0, -1, -1, 0, 0);
  idle(15);
  check_stat(31, 1, 110);

  // end of session on another line while the packet is in lane B
  data(LB, 31, S1, 110, 2, 0, 0);
  expect_dec(LB, ACT_DIRECT, 110, 0, 3'b001);
  idle(8);
  void'(send(LR, KIND_EOS, 31, S1, 116, 16'hFFFF, 0, 0));
  expect_dec(LR, ACT_HOLD, 116, 0, 3'b000);
  idle(45);
  lat_min = 3;
  lat_max = 8;
  release_expect(31, 116, ACT_DIRECT);
  offer_kept(31, 116, ACT_DISCARD, 0, -1, -1, 0, 0);
  idle(15);
  check_stat(31, 1, 116);

  // nothing in the lanes: the heartbeat is held all the same
  void'(send(LA, KIND_HEARTBEAT, 31, S1, 120, 0, 0, 0));
  expect_dec(LA, ACT_HOLD, 120, 0, 3'b000);
  idle(15);
  check_stat(31, 1, 116);
  release_expect(31, 120, ACT_DIRECT);
  offer_kept(31, 120, ACT_DISCARD, 0, -1, -1, 0, 0);
  check_stat(31, 1, 120);
  data(LB, 31, S1, 120, 1);
  expect_dec(LB, ACT_DIRECT, 120, 0, 3'b001);
  idle(15);
endtask

// A first packet that fails while another line's copy arrives. The copy cannot go direct while
// the cancel record waits in lane A, so it is held, and its grant is the channel's first packet
// with the session flag. The copy is decided 0 to 5 cycles after the bad check.
task automatic first_held(int ch, int delay);
  bit [3:0] tag;
  tag = send(LA, KIND_DATA, ch, S1, 1, 1, 0, -1);
  expect_dec(LA, ACT_DIRECT, 1, 0, 3'b010);
  idle(4);
  expect_chk(LA, 1, 1, 2);
  check_line(LA, tag, 1);
  idle(delay);
  data(LB, ch, S1, 1, 1);
  expect_dec(LB, ACT_HOLD, 1, 0, 3'b000);
  idle(8);
  check_stat(ch, 1, 2);
  offer_kept(ch, 1, ACT_HOLD);
  idle(40);
  offer_kept(ch, 1, ACT_DIRECT, 1, 0, 3'b010);
  idle(50);
  check_stat(ch, 1, 2);
  data(LA, ch, S1, 2, 1);
  expect_dec(LA, ACT_DIRECT, 2, 0, 3'b000);
  idle(15);
  check_stat(ch, 1, 3);
endtask

task automatic test_first_held();
  bit [3:0] tag;
  lat_min = 40;
  lat_max = 40;
  for (int n = 0; n < 6; n++) first_held(40 + n, n);

  // Two held packets while the cancel record waits: the lower one is the first packet, and the
  // other is an ordinary offer at E.
  tag = send(LA, KIND_DATA, 46, S1, 10, 2, 0, -1);
  expect_dec(LA, ACT_DIRECT, 10, 0, 3'b010);
  idle(4);
  check_line(LA, tag, 1);
  tick();
  data(LB, 46, S1, 10, 3);
  expect_dec(LB, ACT_HOLD, 10, 0, 3'b000);
  tick();
  data(LR, 46, S1, 13, 2);
  expect_dec(LR, ACT_HOLD, 13, 0, 3'b000);
  idle(50);
  offer_kept(46, 10, ACT_DIRECT, 10, 0, 3'b010);
  offer_kept(46, 13, ACT_DIRECT, 13, 0, 3'b000);
  idle(15);
  check_stat(46, 1, 15);

  // a rebuilt copy held the same way
  tag = send(LA, KIND_DATA, 47, S1, 20, 1, 0, -1);
  expect_dec(LA, ACT_DIRECT, 20, 0, 3'b010);
  idle(4);
  check_line(LA, tag, 1);
  idle(2);
  fix_send(47, S1, 20, 1);
  expect_fix(ACT_HOLD, 20, 0, 3'b100);
  wait_slot0();
  idle(50);
  offer_kept(47, 20, ACT_DIRECT, 20, 0, 3'b110);
  idle(15);
  check_stat(47, 1, 21);
  lat_min = 3;
  lat_max = 8;
endtask

// A heartbeat or end-of-session packet beyond E is held as [s, s) and never moves E. A later
// copy of the skipped messages is delivered without the gap flag, and the held packet is then
// discarded when offered. Without a copy the range is released and the next message carries
// the gap flag.
task automatic beat_beyond(int ch, bit [2:0] kind);
  bit [15:0] count;
  bit [3:0] tag;
  count = (kind == KIND_EOS) ? 16'hFFFF : 16'h0;
  data(LA, ch, S1, 1, 2);
  expect_dec(LA, ACT_DIRECT, 1, 0, 3'b010);
  idle(15);
  void'(send(LA, kind, ch, S1, 6, count));
  expect_dec(LA, ACT_HOLD, 6, 0, 3'b000);
  idle(15);
  check_stat(ch, 1, 3);
  data(LB, ch, S1, 3, 3);
  expect_dec(LB, ACT_DIRECT, 3, 0, 3'b000);
  idle(15);
  check_stat(ch, 1, 6);
  offer_kept(ch, 6, ACT_DISCARD, 0, -1, -1, 0, 0);
  void'(send(LB, kind, ch, S1, 6, count));
  expect_dec(LB, ACT_DISCARD);
  idle(5);
  data(LA, ch, S1, 6, 1);
  expect_dec(LA, ACT_DIRECT, 6, 0, 3'b000);
  idle(15);

  // no copy: the range up to s is released with the gap flag
  void'(send(LR, kind, ch, S1, 10, count));
  expect_dec(LR, ACT_HOLD, 10, 0, 3'b000);
  idle(15);
  check_stat(ch, 1, 7);
  release_expect(ch, 10, ACT_DIRECT);
  offer_kept(ch, 10, ACT_DISCARD, 0, -1, -1, 0, 0);
  check_stat(ch, 1, 10);
  data(LA, ch, S1, 10, 1);
  expect_dec(LA, ACT_DIRECT, 10, 0, 3'b001);
  idle(15);

  // beyond E while a winner is pending
  tag = send(LA, KIND_DATA, ch, S1, 11, 2, 0, -1);
  expect_dec(LA, ACT_DIRECT, 11, 0, 3'b000);
  idle(3);
  void'(send(LB, kind, ch, S1, 16, count));
  expect_dec(LB, ACT_HOLD, 16, 0, 3'b000);
  idle(3);
  check_line(LA, tag, 0);
  idle(10);
  check_stat(ch, 1, 13);
  data(LR, ch, S1, 13, 3);
  expect_dec(LR, ACT_DIRECT, 13, 0, 3'b000);
  idle(15);
  offer_kept(ch, 16, ACT_DISCARD, 0, -1, -1, 0, 0);

  // a held one whose check fails leaves E alone and sends nothing
  tag = send(LA, kind, ch, S1, 20, count, 0, -1);
  expect_dec(LA, ACT_HOLD, 20, 0, 3'b000);
  idle(3);
  expect_res(LA, 1);
  check_line(LA, tag, 1);
  idle(10);
  check_stat(ch, 1, 16);
  data(LB, ch, S1, 16, 4);
  expect_dec(LB, ACT_DIRECT, 16, 0, 3'b000);
  idle(15);
  check_stat(ch, 1, 20);
endtask

task automatic test_beat_beyond();
  beat_beyond(50, KIND_HEARTBEAT);
  beat_beyond(51, KIND_EOS);
endtask

// LOST SHADOWS
// A first packet fails after hold gave up its only shadow: the line shadow before its check,
// a line shadow after its good check, and a rebuilt shadow. The channel returns to no state
// and the next packet is a first packet.
task automatic lost_first(int ch, int kind);
  bit [3:0] tag_winner, tag_shadow;
  tag_winner = send(LA, KIND_DATA, ch, S1, 100, 5, 0, -1);
  expect_dec(LA, ACT_DIRECT, 100, 0, 3'b010);
  idle(3);
  if (kind == 2) begin
    fix_send(ch, S1, 101, 4);
    expect_fix(ACT_SHADOW, 101, 0, 3'b100);
    wait_slot0();
  end else begin
    tag_shadow = send(LB, KIND_DATA, ch, S1, 101, 4, 0, -1);
    expect_dec(LB, ACT_SHADOW, 101, 0, 3'b000);
  end
  data(LR, ch, S1, 107, 2);
  expect_dec(LR, ACT_HOLD, 107, 0, 3'b000);
  idle(4);
  if (kind == 1) begin
    check_line(LB, tag_shadow, 0);
    idle(3);
  end
  shadow_lost(kept_handle(ch, 101));
  idle(3);
  expect_chk(LA, 1, 100, 105);
  check_line(LA, tag_winner, 1);
  idle(4);
  check_stat(ch, 0);
  if (kind == 0) begin
    expect_res(LB, 0);
    check_line(LB, tag_shadow, 0);
    idle(4);
    check_stat(ch, 0);
  end
  offer_kept(ch, 107, ACT_DISCARD);
  data(LB, ch, S2, 7, 2);
  expect_dec(LB, ACT_DIRECT, 7, 0, 3'b010);
  idle(15);
  check_stat(ch, 1, 9);
endtask

task automatic test_lost_first();
  lost_first(8, 0);
  lost_first(9, 1);
  lost_first(10, 2);
endtask

// Promoted shadows reported lost: the only one (no state), one of two open ones (the other is
// granted), and one whose check passed during the promotion (no state).
task automatic test_lost_promoted();
  bit [3:0] tag_winner, tag_b, tag_r;
  tag_winner = send(LA, KIND_DATA, 12, S1, 100, 5, 0, -1);
  expect_dec(LA, ACT_DIRECT, 100, 0, 3'b010);
  idle(3);
  tag_b = send(LB, KIND_DATA, 12, S1, 100, 5, 0, -1);
  expect_dec(LB, ACT_SHADOW, 100, 0, 3'b000);
  idle(4);
  expect_chk(LA, 1, 100, 105);
  check_line(LA, tag_winner, 1);
  idle(6);
  check_stat(12, 1, 105);
  shadow_lost(kept_handle(12, 100));
  idle(4);
  check_stat(12, 0);
  expect_res(LB, 0);
  check_line(LB, tag_b, 0);
  idle(6);
  check_stat(12, 0);
  data(LA, 12, S1, 110, 2);
  expect_dec(LA, ACT_DIRECT, 110, 0, 3'b010);
  idle(15);
  check_stat(12, 1, 112);

  tag_winner = send(LA, KIND_DATA, 13, S1, 300, 4, 0, -1);
  expect_dec(LA, ACT_DIRECT, 300, 0, 3'b010);
  idle(3);
  tag_b = send(LB, KIND_DATA, 13, S1, 300, 4, 0, -1);
  expect_dec(LB, ACT_SHADOW, 300, 0, 3'b000);
  tag_r = send(LR, KIND_DATA, 13, S1, 301, 3, 0, -1);
  expect_dec(LR, ACT_SHADOW, 301, 0, 3'b000);
  idle(4);
  expect_chk(LA, 1, 300, 304);
  check_line(LA, tag_winner, 1);
  idle(6);
  shadow_lost(kept_handle(13, 300));
  idle(4);
  check_stat(13, 1, 304);
  offer_kept(13, 301, ACT_HOLD);
  check_line(LB, tag_b, 0);
  check_line(LR, tag_r, 0, 1);
  idle(6);
  check_stat(13, 1, 304);
  offer_kept(13, 301, ACT_DIRECT, 301, 0, 3'b010);
  idle(15);
  check_stat(13, 1, 304);

  tag_winner = send(LA, KIND_DATA, 14, S1, 500, 3, 0, -1);
  expect_dec(LA, ACT_DIRECT, 500, 0, 3'b010);
  idle(3);
  tag_b = send(LB, KIND_DATA, 14, S1, 500, 3, 0, -1);
  expect_dec(LB, ACT_SHADOW, 500, 0, 3'b000);
  idle(4);
  expect_chk(LA, 1, 500, 503);
  check_line(LA, tag_winner, 1);
  idle(6);
  check_line(LB, tag_b, 0);
  idle(4);
  check_stat(14, 1, 503);
  shadow_lost(kept_handle(14, 500));
  idle(4);
  check_stat(14, 0);
  data(LR, 14, S1, 503, 2);
  expect_dec(LR, ACT_DIRECT, 503, 0, 3'b010);
  idle(15);
  check_stat(14, 1, 505);
endtask

// A failed first packet with two shadows, one of them lost. Lost before its check, it holds
// back no grant of the other. Lost after its good check, it does not make the promotion
// certain, so the other one's failure leaves no state.
task automatic lost_two(int ch, bit lose_good);
  bit [3:0] tag_winner, tag_b, tag_r;
  tag_winner = send(LA, KIND_DATA, ch, S1, 700, 6, 0, -1);
  expect_dec(LA, ACT_DIRECT, 700, 0, 3'b010);
  idle(3);
  tag_b = send(LB, KIND_DATA, ch, S1, 700, 6, 0, -1);
  expect_dec(LB, ACT_SHADOW, 700, 0, 3'b000);
  tag_r = send(LR, KIND_DATA, ch, S1, 702, 4, 0, -1);
  expect_dec(LR, ACT_SHADOW, 702, 0, 3'b000);
  idle(4);
  if (lose_good) begin
    check_line(LB, tag_b, 0);
    idle(2);
  end
  shadow_lost(kept_handle(ch, 700));
  idle(3);
  expect_chk(LA, 1, 700, 706);
  check_line(LA, tag_winner, 1);
  idle(6);
  check_stat(ch, 1, 706);
  if (lose_good) begin
    check_line(LR, tag_r, 1);
    idle(6);
    check_stat(ch, 0);
    data(LA, ch, S1, 706, 1);
    expect_dec(LA, ACT_DIRECT, 706, 0, 3'b010);
    idle(15);
    check_stat(ch, 1, 707);
  end else begin
    check_line(LR, tag_r, 0);
    idle(6);
    offer_kept(ch, 702, ACT_DIRECT, 702, 0, 3'b010);
    check_line(LB, tag_b, 0);
    idle(15);
    check_stat(ch, 1, 706);
  end
endtask

task automatic test_lost_two();
  lost_two(16, 0);
  lost_two(17, 1);
endtask

// Lost reports that meet a check in their cycle. The report comes first, so a shadow lost as
// its winner fails is not promoted, one lost as its own check passes counts nothing, and a
// promoted one lost as its own check passes ends the promotion.
task automatic test_lost_meet();
  bit [3:0] tag_winner, tag_b, tag_r;
  int from;

  // with the winner's bad check, only shadow
  tag_winner = send(LA, KIND_DATA, 18, S1, 100, 4, 0, -1);
  expect_dec(LA, ACT_DIRECT, 100, 0, 3'b010);
  idle(3);
  tag_b = send(LB, KIND_DATA, 18, S1, 100, 4, 0, -1);
  expect_dec(LB, ACT_SHADOW, 100, 0, 3'b000);
  idle(4);
  shadow_lost(kept_handle(18, 100));
  expect_chk(LA, 1, 100, 104);
  check_line(LA, tag_winner, 1);
  idle(6);
  check_stat(18, 0);
  check_line(LB, tag_b, 0);
  idle(6);
  check_stat(18, 0);

  // with the winner's bad check, two shadows, the passed one lost
  tag_winner = send(LA, KIND_DATA, 19, S1, 200, 4, 0, -1);
  expect_dec(LA, ACT_DIRECT, 200, 0, 3'b010);
  idle(3);
  tag_b = send(LB, KIND_DATA, 19, S1, 200, 4, 0, -1);
  expect_dec(LB, ACT_SHADOW, 200, 0, 3'b000);
  tag_r = send(LR, KIND_DATA, 19, S1, 201, 3, 0, -1);
  expect_dec(LR, ACT_SHADOW, 201, 0, 3'b000);
  idle(4);
  check_line(LB, tag_b, 0);
  idle(3);
  shadow_lost(kept_handle(19, 200));
  expect_chk(LA, 1, 200, 204);
  check_line(LA, tag_winner, 1);
  idle(6);
  check_stat(19, 1, 204);
  offer_kept(19, 201, ACT_HOLD);
  check_line(LR, tag_r, 0);
  idle(6);
  offer_kept(19, 201, ACT_DIRECT, 201, 0, 3'b010);
  idle(15);

  // with its own good check, then the winner fails
  tag_winner = send(LA, KIND_DATA, 20, S1, 300, 4, 0, -1);
  expect_dec(LA, ACT_DIRECT, 300, 0, 3'b010);
  idle(3);
  tag_b = send(LB, KIND_DATA, 20, S1, 300, 4, 0, -1);
  expect_dec(LB, ACT_SHADOW, 300, 0, 3'b000);
  idle(4);
  shadow_lost(kept_handle(20, 300));
  expect_res(LB, 0);
  check_line(LB, tag_b, 0);
  idle(4);
  expect_chk(LA, 1, 300, 304);
  check_line(LA, tag_winner, 1);
  idle(6);
  check_stat(20, 0);

  // with its own good check, then the winner passes: no DUPLICATE
  data(LA, 21, S1, 390, 10);
  expect_dec(LA, ACT_DIRECT, 390, 0, 3'b010);
  idle(15);
  tag_winner = send(LA, KIND_DATA, 21, S1, 400, 4, 0, -1);
  expect_dec(LA, ACT_DIRECT, 400, 0, 3'b000);
  idle(3);
  tag_b = send(LB, KIND_DATA, 21, S1, 400, 4, 0, -1);
  expect_dec(LB, ACT_SHADOW, 400, 0, 3'b000);
  idle(4);
  from = duplicates_seen;
  shadow_lost(kept_handle(21, 400));
  check_line(LB, tag_b, 0);
  idle(4);
  check_line(LA, tag_winner, 0);
  check_duplicates(from, 0);
  idle(6);
  check_stat(21, 1, 404);

  // with the winner's good check: no DUPLICATE at the shadow's later good check
  tag_winner = send(LA, KIND_DATA, 21, S1, 404, 4, 0, -1);
  expect_dec(LA, ACT_DIRECT, 404, 0, 3'b000);
  idle(3);
  tag_b = send(LB, KIND_DATA, 21, S1, 404, 4, 0, -1);
  expect_dec(LB, ACT_SHADOW, 404, 0, 3'b000);
  idle(4);
  from = duplicates_seen;
  shadow_lost(kept_handle(21, 404));
  check_line(LA, tag_winner, 0);
  idle(4);
  check_line(LB, tag_b, 0);
  check_duplicates(from, 0);
  idle(6);
  check_stat(21, 1, 408);

  // a promoted shadow lost with its own good check
  tag_winner = send(LA, KIND_DATA, 22, S1, 500, 4, 0, -1);
  expect_dec(LA, ACT_DIRECT, 500, 0, 3'b010);
  idle(3);
  tag_b = send(LB, KIND_DATA, 22, S1, 500, 4, 0, -1);
  expect_dec(LB, ACT_SHADOW, 500, 0, 3'b000);
  idle(4);
  expect_chk(LA, 1, 500, 504);
  check_line(LA, tag_winner, 1);
  idle(6);
  check_stat(22, 1, 504);
  shadow_lost(kept_handle(22, 500));
  check_line(LB, tag_b, 0);
  idle(6);
  check_stat(22, 0);
  data(LA, 22, S1, 504, 1);
  expect_dec(LA, ACT_DIRECT, 504, 0, 3'b010);
  idle(15);
  check_stat(22, 1, 505);
endtask

// Line B's entry holds channel 40's promoted shadow, so the good B shadows of channels 41
// and 42 are untracked. Their lost reports name the channel: channel 41 loses its only good
// shadow before its first packet fails and returns to no state at that check, and channel
// 42 ends its promotion when the report comes after the check.
task automatic test_lost_untracked();
  bit [3:0] tag_winner;
  tag_winner = send(LA, KIND_DATA, 40, S1, 100, 4, 0, -1);
  expect_dec(LA, ACT_DIRECT, 100, 0, 3'b010);
  idle(3);
  data(LB, 40, S1, 100, 4, 0, 0);
  expect_dec(LB, ACT_SHADOW, 100, 0, 3'b000);
  idle(6);
  expect_chk(LA, 1, 100, 104);
  check_line(LA, tag_winner, 1);
  idle(6);
  check_stat(40, 1, 104);

  tag_winner = send(LA, KIND_DATA, 41, S1, 200, 4, 0, -1);
  expect_dec(LA, ACT_DIRECT, 200, 0, 3'b010);
  idle(3);
  data(LB, 41, S1, 200, 4, 0, 0);
  expect_dec(LB, ACT_SHADOW, 200, 0, 3'b000);
  idle(6);
  shadow_lost(kept_handle(41, 200));
  idle(4);
  expect_chk(LA, 1, 200, 204);
  check_line(LA, tag_winner, 1);
  idle(6);
  check_stat(41, 0);

  tag_winner = send(LA, KIND_DATA, 42, S1, 300, 4, 0, -1);
  expect_dec(LA, ACT_DIRECT, 300, 0, 3'b010);
  idle(3);
  data(LB, 42, S1, 300, 4, 0, 0);
  expect_dec(LB, ACT_SHADOW, 300, 0, 3'b000);
  idle(6);
  expect_chk(LA, 1, 300, 304);
  check_line(LA, tag_winner, 1);
  idle(6);
  check_stat(42, 1, 304);
  shadow_lost(kept_handle(42, 300));
  idle(6);
  check_stat(42, 0);

  offer_kept(40, 100, ACT_DIRECT, 100, 0, 3'b010);
  idle(15);
  check_stat(40, 1, 104);
endtask

// Two good B shadows of a failed first packet, the second untracked because the first holds
// line B's entry. One of them is reported lost after the promotion starts, and the other is
// still granted as the first packet.
task automatic lost_untracked_two(int ch, bit lose_low);
  bit [3:0] tag_winner;
  longint unsigned keep_first;
  tag_winner = send(LA, KIND_DATA, ch, S1, 800, 8, 0, -1);
  expect_dec(LA, ACT_DIRECT, 800, 0, 3'b010);
  idle(3);
  data(LB, ch, S1, 800, 4, 0, 0);
  expect_dec(LB, ACT_SHADOW, 800, 0, 3'b000);
  idle(4);
  data(LB, ch, S1, 804, 4, 0, 0);
  expect_dec(LB, ACT_SHADOW, 804, 0, 3'b000);
  idle(6);
  expect_chk(LA, 1, 800, 808);
  check_line(LA, tag_winner, 1);
  idle(6);
  check_stat(ch, 1, 808);
  shadow_lost(kept_handle(ch, lose_low ? 800 : 804));
  idle(6);
  check_stat(ch, 1, 808);
  keep_first = lose_low ? 804 : 800;
  offer_kept(ch, keep_first, ACT_DIRECT, keep_first, 0, 3'b010);
  idle(15);
  check_stat(ch, 1, keep_first + 4);
endtask

task automatic test_lost_untracked_two();
  lost_untracked_two(24, 0);
  lost_untracked_two(25, 1);
endtask

// A lost shadow of an ordinary winner changes nothing at the ports: a bad check restores E
// to d and the span is a range as before, a good one counts no DUPLICATE, and a report of a
// handle the arbiter no longer tracks changes nothing.
task automatic test_lost_ordinary();
  bit [3:0] tag_winner, tag_b;
  bit [9:0] handle;
  int from;
  data(LA, 23, S1, 90, 10);
  expect_dec(LA, ACT_DIRECT, 90, 0, 3'b010);
  idle(15);
  tag_winner = send(LA, KIND_DATA, 23, S1, 98, 6, 0, -1);
  expect_dec(LA, ACT_DIRECT, 100, 2, 3'b000);
  idle(3);
  tag_b = send(LB, KIND_DATA, 23, S1, 100, 4, 0, -1);
  expect_dec(LB, ACT_SHADOW, 100, 0, 3'b000);
  data(LR, 23, S1, 106, 2);
  expect_dec(LR, ACT_HOLD, 106, 0, 3'b000);
  idle(4);
  handle = kept_handle(23, 100);
  shadow_lost(handle);
  idle(3);
  expect_chk(LA, 1, 100, 104);
  check_line(LA, tag_winner, 1);
  idle(4);
  check_stat(23, 1, 100);
  expect_res(LB, 0);
  check_line(LB, tag_b, 0);
  idle(6);
  check_stat(23, 1, 100);
  checks++;
  if (kept_index(23, 100) >= 0) fail("lost shadow of a failed winner kept as a held packet");
  shadow_lost(handle);
  idle(4);
  release_expect(23, 106, ACT_DIRECT);
  offer_kept(23, 106, ACT_DIRECT, 106, 0, 3'b001);
  idle(15);
  check_stat(23, 1, 108);

  // a good winner
  tag_winner = send(LA, KIND_DATA, 23, S1, 108, 3, 0, -1);
  expect_dec(LA, ACT_DIRECT, 108, 0, 3'b000);
  idle(3);
  tag_b = send(LB, KIND_DATA, 23, S1, 108, 3, 0, -1);
  expect_dec(LB, ACT_SHADOW, 108, 0, 3'b000);
  idle(4);
  from = duplicates_seen;
  shadow_lost(kept_handle(23, 108));
  idle(3);
  check_line(LB, tag_b, 0);
  idle(3);
  check_line(LA, tag_winner, 0);
  check_duplicates(from, 0);
  idle(6);
  check_stat(23, 1, 111);
endtask

// SESSIONS DURING A PROMOTION
// A data header of another session while the channel waits for the grant of a promoted
// shadow, of a held first packet or of the rest of a diverted first packet is decided as if
// the first packet had gone direct (Interface specification, Sessions). A new session waits
// and is held with the new-session flag, a third one is dropped, and once the waiting
// session commits the first packet's session is the previous one and is dropped too. The
// first packet is granted with the session flag and the new session starts after it.
task automatic promote_session_shadow(int ch);
  bit [3:0] tag_winner, tag_shadow, tag_new;
  tag_winner = send(LA, KIND_DATA, ch, S1, 100, 5, 0, -1);
  expect_dec(LA, ACT_DIRECT, 100, 0, 3'b010);
  idle(3);
  tag_shadow = send(LB, KIND_DATA, ch, S1, 100, 5, 0, -1);
  expect_dec(LB, ACT_SHADOW, 100, 0, 3'b000);
  idle(4);
  expect_chk(LA, 1, 100, 105);
  check_line(LA, tag_winner, 1);
  idle(6);
  check_stat(ch, 1, 105);

  tag_new = send(LR, KIND_DATA, ch, S2, 1, 2, 0, -1);
  expect_dec(LR, ACT_HOLD, 1, 0, 3'b010);
  idle(3);
  data(LREC, ch, S3, 1, 1);
  expect_dec(LREC, ACT_DISCARD);
  idle(4);
  check_line(LR, tag_new, 0);
  idle(4);
  data(LREC, ch, S1, 105, 2);
  expect_dec(LREC, ACT_DISCARD);
  idle(6);
  check_stat(ch, 1, 105);

  check_line(LB, tag_shadow, 0);
  idle(6);
  offer_kept(ch, 100, ACT_DIRECT, 100, 0, 3'b010);
  idle(15);
  check_stat(ch, 1, 105);
  session_start(ch, 1);
  idle(15);
  check_stat(ch, 1, 3);
endtask

// The first packet cannot go direct while its own cancel record waits in lane A.
task automatic promote_session_held(int ch);
  bit [3:0] tag, tag_new;
  lat_min = 40;
  lat_max = 40;
  tag = send(LA, KIND_DATA, ch, S1, 1, 1, 0, -1);
  expect_dec(LA, ACT_DIRECT, 1, 0, 3'b010);
  idle(4);
  expect_chk(LA, 1, 1, 2);
  check_line(LA, tag, 1);
  tick();
  data(LB, ch, S1, 1, 1);
  expect_dec(LB, ACT_HOLD, 1, 0, 3'b000);
  idle(8);
  check_stat(ch, 1, 2);

  tag_new = send(LR, KIND_DATA, ch, S2, 50, 2, 0, -1);
  expect_dec(LR, ACT_HOLD, 50, 0, 3'b010);
  idle(3);
  data(LREC, ch, S3, 1, 1);
  expect_dec(LREC, ACT_DISCARD);
  idle(4);
  check_line(LR, tag_new, 0);
  idle(4);
  data(LREC, ch, S1, 2, 1);
  expect_dec(LREC, ACT_DISCARD);
  idle(40);
  check_stat(ch, 1, 2);

  offer_kept(ch, 1, ACT_DIRECT, 1, 0, 3'b010);
  idle(50);
  check_stat(ch, 1, 2);
  session_start(ch, 50);
  idle(50);
  check_stat(ch, 1, 52);
  lat_min = 3;
  lat_max = 8;
endtask

// Lane A diverts the first packet at its first message, so hold delivers all of it. The
// new session's header comes after the diversion is applied.
task automatic promote_session_divert(int ch);
  bit [3:0] tag_first, tag_new;
  plan_divert(LA, ch, 0);
  tag_first = send(LA, KIND_DATA, ch, S1, 100, 4, 0, -1);
  expect_dec(LA, ACT_DIRECT, 100, 0, 3'b010);
  idle(12);
  check_stat(ch, 1);

  tag_new = send(LB, KIND_DATA, ch, S2, 1, 2, 0, -1);
  expect_dec(LB, ACT_HOLD, 1, 0, 3'b010);
  idle(3);
  data(LREC, ch, S3, 1, 1);
  expect_dec(LREC, ACT_DISCARD);
  idle(4);
  check_line(LA, tag_first, 0);
  idle(2);
  check_line(LB, tag_new, 0);
  idle(4);
  data(LR, ch, S1, 104, 1);
  expect_dec(LR, ACT_DISCARD);
  idle(15);

  offer_kept(ch, 100, ACT_DIRECT, 100, 0, 3'b010);
  idle(15);
  check_stat(ch, 1, 104);
  session_start(ch, 1);
  idle(15);
  check_stat(ch, 1, 3);
endtask

task automatic test_promote_session_shadow();
  promote_session_shadow(30);
endtask

task automatic test_promote_session_held();
  promote_session_held(31);
endtask

task automatic test_promote_session_divert();
  promote_session_divert(32);
endtask

// A promotion whose only surviving good shadow came from an offer answered SHADOW. Line R's
// copy is held behind a first packet that then fails alone, so hold still keeps it when the
// next first packet arrives, and its offer is answered SHADOW. Two good B copies are the line
// shadows of that first packet. It fails, both B copies are reported lost, and R's copy is
// still a shadow that hold keeps, so the promotion waits for it and grants it as the first
// packet (Interface specification, Sessions).
task automatic test_promote_offered();
  bit [3:0] tag;
  int i;
  tag = send(LA, KIND_DATA, 34, S1, 100, 4, 0, -1);
  expect_dec(LA, ACT_DIRECT, 100, 0, 3'b010);
  idle(3);
  data(LR, 34, S1, 104, 4, 0, 0);
  expect_dec(LR, ACT_HOLD, 104, 0, 3'b000);
  idle(4);
  expect_chk(LA, 1, 100, 104);
  check_line(LA, tag, 1);
  idle(6);
  check_stat(34, 0);

  tag = send(LA, KIND_DATA, 34, S1, 100, 8, 0, -1);
  expect_dec(LA, ACT_DIRECT, 100, 0, 3'b010);
  idle(3);
  data(LB, 34, S1, 100, 4, 0, 0);
  expect_dec(LB, ACT_SHADOW, 100, 0, 3'b000);
  idle(4);
  data(LB, 34, S1, 104, 2, 0, 0);
  expect_dec(LB, ACT_SHADOW, 104, 0, 3'b000);
  idle(6);
  offer_kept(34, 104, ACT_SHADOW, 0, -1, -1, 0, 4);
  idle(4);
  expect_chk(LA, 1, 100, 108);
  check_line(LA, tag, 1);
  idle(6);
  check_stat(34, 1, 108);

  shadow_lost(kept_handle(34, 100));
  i = kept_index(34, 104, 2);
  if (i < 0) fail("second B shadow not kept");
  else shadow_lost(model.kept[i].handle);
  idle(8);
  check_stat(34, 1, 108);
  offer_kept(34, 104, ACT_DIRECT, 104, 0, 3'b010, 0, 4);
  idle(15);
  check_stat(34, 1, 108);
  data(LA, 34, S1, 108, 1);
  expect_dec(LA, ACT_DIRECT, 108, 0, 3'b000);
  idle(15);
  check_stat(34, 1, 109);
endtask

// Good shadows answered SHADOW to an offer count towards the promotion once per packet.
// Line B's entry holds channel 40's promoted shadow, so the B shadows below are untracked.
// Channel 44 keeps R's packet from a first packet that failed without a shadow, and offers
// it as a shadow of the next first packet, so losing the B shadow leaves that packet to be
// granted. Channel 45 offers its B shadow twice, which counts it once, so its loss ends the
// promotion.
task automatic test_lost_offered();
  bit [3:0] tag_winner;
  tag_winner = send(LA, KIND_DATA, 40, S1, 100, 4, 0, -1);
  expect_dec(LA, ACT_DIRECT, 100, 0, 3'b010);
  idle(3);
  data(LB, 40, S1, 100, 4, 0, 0);
  expect_dec(LB, ACT_SHADOW, 100, 0, 3'b000);
  idle(6);
  expect_chk(LA, 1, 100, 104);
  check_line(LA, tag_winner, 1);
  idle(6);
  check_stat(40, 1, 104);

  tag_winner = send(LA, KIND_DATA, 44, S1, 800, 4, 0, -1);
  expect_dec(LA, ACT_DIRECT, 800, 0, 3'b010);
  idle(3);
  data(LR, 44, S1, 806, 2);
  expect_dec(LR, ACT_HOLD, 806, 0, 3'b000);
  idle(6);
  expect_chk(LA, 1, 800, 804);
  check_line(LA, tag_winner, 1);
  idle(6);
  check_stat(44, 0);

  tag_winner = send(LA, KIND_DATA, 44, S1, 800, 8, 0, -1);
  expect_dec(LA, ACT_DIRECT, 800, 0, 3'b010);
  idle(3);
  data(LB, 44, S1, 800, 4, 0, 0);
  expect_dec(LB, ACT_SHADOW, 800, 0, 3'b000);
  idle(6);
  offer_kept(44, 806, ACT_SHADOW);
  idle(4);
  expect_chk(LA, 1, 800, 808);
  check_line(LA, tag_winner, 1);
  idle(6);
  check_stat(44, 1, 808);
  shadow_lost(kept_handle(44, 800));
  idle(6);
  check_stat(44, 1, 808);
  offer_kept(44, 806, ACT_DIRECT, 806, 0, 3'b010);
  idle(15);
  check_stat(44, 1, 808);

  tag_winner = send(LA, KIND_DATA, 45, S1, 900, 4, 0, -1);
  expect_dec(LA, ACT_DIRECT, 900, 0, 3'b010);
  idle(3);
  data(LB, 45, S1, 900, 4, 0, 0);
  expect_dec(LB, ACT_SHADOW, 900, 0, 3'b000);
  idle(6);
  offer_kept(45, 900, ACT_SHADOW);
  idle(4);
  offer_kept(45, 900, ACT_SHADOW);
  idle(4);
  expect_chk(LA, 1, 900, 904);
  check_line(LA, tag_winner, 1);
  idle(6);
  check_stat(45, 1, 904);
  shadow_lost(kept_handle(45, 900));
  idle(6);
  check_stat(45, 0);

  offer_kept(40, 100, ACT_DIRECT, 100, 0, 3'b010);
  idle(15);
  check_stat(40, 1, 104);
endtask

// Each test runs in its own process, so Verilator emits it as a coroutine of its own. One
// coroutine holding every inlined test took minutes and several GB to compile.
task automatic run_test(string name);
  case (name)
    "arb_decide": fork test_decide(); join
    "arb_rec_filter": fork test_rec_filter(); join
    "arb_same_cycle": fork test_same_cycle(); join
    "arb_check_meet": fork test_check_meet(); join
    "arb_partial_cancel": fork test_partial_cancel(); join
    "arb_session_lag": fork test_session_lag(); join
    "arb_corrupt": fork test_corrupt(); join
    "arb_wrap": fork test_wrap(); join
    "arb_heartbeat": fork test_heartbeat(); join
    "arb_chan_reset": fork test_chan_reset(); join
    "arb_quiesce": fork test_quiesce(); join
    "arb_cand_offer": fork test_cand_offer(); join
    "arb_range_release": fork test_range_release(); join
    "arb_cand_open_check": fork test_cand_open_check(); join
    "arb_divert": fork test_divert(); join
    "arb_fix_alternate": fork test_fix_alternate(); join
    "arb_session_hold": fork test_session_hold(); join
    "arb_heartbeat_hold": fork test_heartbeat_hold(); join
    "arb_no_handle": fork test_no_handle(); join
    "arb_lane_limit": fork test_lane_limit(); join
    "arb_divert_follow": fork test_divert_follow(); join
    "arb_follow_cancel": fork test_follow_cancel(); join
    "arb_divert_ignored": fork test_divert_ignored(); join
    "arb_divert_reset": fork test_divert_reset(); join
    "arb_divert_busy": fork test_divert_busy(); join
    "arb_shadow_count": fork test_shadow_count(); join
    "arb_divert_heartbeat": fork test_divert_heartbeat(); join
    "arb_divert_gap": fork test_divert_gap(); join
    "arb_release_divert": fork test_release_divert(); join
    "arb_session_read": fork test_session_read(); join
    "arb_promote": fork test_promote(); join
    "arb_first_shadow": fork test_first_shadow(); join
    "arb_beat_span": fork test_beat_span(); join
    "arb_promote_next": fork test_promote_next(); join
    "arb_promote_stale": fork test_promote_stale(); join
    "arb_beat_lane": fork test_beat_lane(); join
    "arb_first_held": fork test_first_held(); join
    "arb_beat_beyond": fork test_beat_beyond(); join
    "arb_lost_first": fork test_lost_first(); join
    "arb_lost_promoted": fork test_lost_promoted(); join
    "arb_lost_two": fork test_lost_two(); join
    "arb_lost_meet": fork test_lost_meet(); join
    "arb_lost_ordinary": fork test_lost_ordinary(); join
    "arb_lost_untracked": fork test_lost_untracked(); join
    "arb_lost_untracked_two": fork test_lost_untracked_two(); join
    "arb_promote_session_shadow": fork test_promote_session_shadow(); join
    "arb_promote_session_held": fork test_promote_session_held(); join
    "arb_promote_session_divert": fork test_promote_session_divert(); join
    "arb_promote_offered": fork test_promote_offered(); join
    "arb_lost_offered": fork test_lost_offered(); join
    "arb_random_1": fork test_random(3000, 0); join
    "arb_random_2": fork test_random(3000, 0); join
    "arb_random_3": fork test_random(3000, 0); join
    "arb_random_reset": fork test_random(4000, 1); join
    "arb_random_skew": fork test_random(4000, 0, 1); join
    "arb_random_lost": fork test_random(3000, 0, 0, 15); join
    default: fail({"unknown test ", name});
  endcase
endtask
