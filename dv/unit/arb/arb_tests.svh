localparam int LA = 0;
localparam int LB = 1;
localparam int LR = 2;
localparam int LREC = 3;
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
  data(LA, 1, S1, 115, 3);
  expect_dec(LA, ACT_DIRECT, 115, 0, 3'b001);
  idle(15);

  // a pending winner holds back another line
  tag = send(LA, KIND_DATA, 1, S1, 118, 2, 0, -1);
  expect_dec(LA, ACT_DIRECT, 118, 0, 3'b000);
  idle(3);
  data(LB, 1, S1, 120, 2);
  expect_dec(LB, ACT_DISCARD);
  idle(2);
  check_line(LA, tag, 0);
  idle(15);

  // a packet in another lane holds back another line
  data(LA, 1, S1, 120, 2, 0, 0);
  expect_dec(LA, ACT_DIRECT, 120, 0, 3'b000);
  tick();
  data(LB, 1, S1, 122, 3);
  expect_dec(LB, ACT_DISCARD);
  idle(15);
  data(LA, 1, S1, 122, 3);
  expect_dec(LA, ACT_DIRECT, 122, 0, 3'b000);
  idle(15);
  data(LREC, 1, S1, 124, 3);
  expect_dec(LREC, ACT_DIRECT, 125, 1, 3'b100);
  idle(15);

  // new session, then the previous one
  data(LA, 1, S2, 1, 3);
  expect_dec(LA, ACT_DIRECT, 1, 0, 3'b010);
  idle(15);
  data(LB, 1, S1, 127, 2);
  expect_dec(LB, ACT_DISCARD);
  idle(5);

  // heartbeat and end of session
  void'(send(LA, KIND_HEARTBEAT, 1, S2, 4, 0));
  expect_dec(LA, ACT_DISCARD);
  idle(5);
  void'(send(LA, KIND_HEARTBEAT, 1, S2, 9, 0));
  expect_dec(LA, ACT_DISCARD);
  idle(5);
  data(LA, 1, S2, 9, 2);
  expect_dec(LA, ACT_DIRECT, 9, 0, 3'b001);
  idle(15);
  void'(send(LA, KIND_EOS, 1, S2, 11, 16'hFFFF));
  expect_dec(LA, ACT_DISCARD);
  idle(5);
  void'(send(LA, KIND_EOS, 1, S2, 13, 16'hFFFF));
  idle(5);
  data(LB, 1, S2, 11, 4);
  expect_dec(LB, ACT_DIRECT, 13, 2, 3'b001);
  idle(15);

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

  // CHAN_STATE saturates its packet count at 7
  lat_min = 60;
  lat_max = 60;
  for (int n = 0; n < 9; n++) begin
    data(LA, 1, S2, 16 + n, 1, 0, 0);
    expect_dec(LA, ACT_DIRECT, 16 + n, 0, 3'b000);
    tick();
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

  data(LA, 2, S1, 201, 4);
  data(LB, 2, S1, 201, 4);
  data(LR, 2, S1, 201, 4);
  expect_dec(LA, ACT_DIRECT, 201, 0, 3'b000);
  expect_dec(LB, ACT_DISCARD);
  expect_dec(LR, ACT_DISCARD);
  idle(15);

  data(LA, 2, S1, 205, 5);
  data(LB, 2, S1, 207, 5);
  data(LR, 2, S1, 210, 5);
  expect_dec(LA, ACT_DIRECT, 205, 0, 3'b000);
  expect_dec(LB, ACT_DISCARD);
  expect_dec(LR, ACT_DISCARD);
  idle(15);

  data(LA, 2, S1, 205, 5);
  data(LB, 2, S1, 210, 2);
  expect_dec(LA, ACT_DISCARD);
  expect_dec(LB, ACT_DIRECT, 210, 0, 3'b000);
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

  // back to back: the later header sees the earlier one's E
  data(LA, 2, S1, 212, 3, 0, 0);
  expect_dec(LA, ACT_DIRECT, 212, 0, 3'b000);
  tick();
  data(LB, 2, S1, 212, 3);
  expect_dec(LB, ACT_DISCARD);
  tick();
  data(LR, 2, S1, 213, 4);
  expect_dec(LR, ACT_DISCARD);
  idle(15);
  data(LA, 2, S1, 215, 2, 0, 0);
  expect_dec(LA, ACT_DIRECT, 215, 0, 3'b000);
  tick();
  data(LA, 2, S1, 217, 2, 0, 0);
  expect_dec(LA, ACT_DIRECT, 217, 0, 3'b000);
  tick();
  data(LA, 2, S1, 218, 3, 0, 0);
  expect_dec(LA, ACT_DIRECT, 219, 1, 3'b000);
  idle(15);

  // a bad check restores E for a header of the same line in the check's cycle
  tag = send(LA, KIND_DATA, 2, S1, 221, 3, 1, 1);
  expect_dec(LA, ACT_DIRECT, 221, 0, 3'b000);
  expect_chk(LA, 1, 221, 224);
  tick();
  data(LA, 2, S1, 221, 3);
  expect_dec(LA, ACT_DIRECT, 221, 0, 3'b000);
  idle(15);
  tag = send(LA, KIND_DATA, 2, S1, 224, 2, 1, 2);
  expect_dec(LA, ACT_DIRECT, 224, 0, 3'b000);
  expect_chk(LA, 1, 224, 226);
  idle(2);
  data(LA, 2, S1, 224, 2);
  expect_dec(LA, ACT_DIRECT, 224, 0, 3'b000);
  idle(15);

  // a heartbeat that fails with its own header leaves nothing for the next line
  void'(send(LA, KIND_HEARTBEAT, 2, S1, 240, 0, 1, 0));
  data(LB, 2, S1, 226, 2);
  expect_dec(LA, ACT_DISCARD);
  expect_dec(LB, ACT_DIRECT, 226, 0, 3'b000);
  idle(15);

  // four lines of one channel
  data(LA, 2, S1, 228, 2);
  data(LB, 2, S1, 229, 3);
  data(LR, 2, S1, 230, 3);
  data(LREC, 2, S1, 232, 3);
  expect_dec(LA, ACT_DIRECT, 228, 0, 3'b000);
  expect_dec(LB, ACT_DISCARD);
  expect_dec(LR, ACT_DISCARD);
  expect_dec(LREC, ACT_DISCARD);
  idle(15);

  // first packets of a new channel on two lines at once
  data(LB, 7, S1, 500, 2);
  data(LR, 7, S1, 500, 2);
  expect_dec(LB, ACT_DIRECT, 500, 0, 3'b010);
  expect_dec(LR, ACT_DISCARD);
  idle(15);

  // a session switch on A and the old session on B in the same cycle
  data(LA, 7, S2, 1, 2);
  data(LB, 7, S1, 502, 2);
  expect_dec(LA, ACT_DIRECT, 1, 0, 3'b010);
  expect_dec(LB, ACT_DISCARD);
  idle(15);
  check_stat(2, 1, 230);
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
  expect_dec(LB, ACT_DISCARD);
  idle(15);
  data(LB, 20, S1, 400, 10);
  expect_dec(LB, ACT_DIRECT, 400, 0, 3'b000);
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
  expect_dec(LB, ACT_DISCARD);
  idle(15);
  check_stat(20, 1, 420);

  // a header while its line's previous check is still open is not direct
  tag = send(LA, KIND_DATA, 20, S1, 420, 2, 0, -1);
  expect_dec(LA, ACT_DIRECT, 420, 0, 3'b000);
  idle(15);
  data(LA, 22, S1, 5, 1);
  expect_dec(LA, ACT_DISCARD);
  idle(3);
  check_line(LA, tag, 0);
  idle(15);

  // a heartbeat with its own good check moves E for the next line in the same cycle
  void'(send(LA, KIND_HEARTBEAT, 20, S1, 430, 0, 0, 0));
  data(LB, 20, S1, 430, 2);
  expect_dec(LA, ACT_DISCARD);
  expect_dec(LB, ACT_DIRECT, 430, 0, 3'b001);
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
  expect_dec(LA, ACT_DIRECT, 1, 0, 3'b010);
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

  data(LA, 8, S3, 1, 1, 1);
  expect_dec(LA, ACT_DIRECT, 1, 0, 3'b010);
  expect_chk(LA, 1, 1, 2);
  idle(15);
  check_stat(8, 1, 6);
  data(LA, 8, S2, 6, 2);
  expect_dec(LA, ACT_DIRECT, 6, 0, 3'b000);
  idle(15);
  data(LB, 8, S1, 100, 1);
  expect_dec(LB, ACT_DISCARD);
  idle(5);
  data(LB, 8, S3, 1, 1);
  expect_dec(LB, ACT_DIRECT, 1, 0, 3'b010);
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
  expect_dec(LA, ACT_DIRECT, 1000, 0, 3'b010);
  expect_chk(LA, 1, 1000, 1003);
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
  expect_dec(LA, ACT_DIRECT, 5000000, 0, 3'b001);
  expect_chk(LA, 1, 1005, 5000002);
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
  expect_dec(LB, ACT_DIRECT, 139, 0, 3'b001);
  idle(15);
  check_stat(10, 1, 140);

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
  idle(5);
  data(LB, 11, S1, 57, 3);
  expect_dec(LB, ACT_DISCARD);
  idle(5);
  data(LA, 11, S1, 60, 2);
  expect_dec(LA, ACT_DIRECT, 60, 0, 3'b001);
  idle(15);
  data(LA, 11, S1, 62, 1);
  expect_dec(LA, ACT_DIRECT, 62, 0, 3'b000);
  idle(15);
  void'(send(LA, KIND_HEARTBEAT, 11, S1, 70, 0, 1, 0));
  idle(5);
  data(LA, 11, S1, 63, 2);
  expect_dec(LA, ACT_DIRECT, 63, 0, 3'b000);
  idle(15);
  tag = send(LA, KIND_HEARTBEAT, 11, S1, 80, 0, 0, -1);
  idle(2);
  data(LB, 11, S1, 65, 1);
  expect_dec(LB, ACT_DISCARD);
  idle(2);
  check_line(LA, tag, 1);
  idle(5);
  data(LB, 11, S1, 65, 1);
  expect_dec(LB, ACT_DIRECT, 65, 0, 3'b000);
  idle(15);
  void'(send(LR, KIND_EOS, 11, S1, 66, 16'hFFFF));
  idle(5);
  void'(send(LR, KIND_EOS, 11, S1, 70, 16'hFFFF));
  idle(5);
  data(LB, 11, S1, 70, 1);
  expect_dec(LB, ACT_DIRECT, 70, 0, 3'b001);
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

  // datapath clear with headers in both stages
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
} venue_t;

task automatic test_random(int n_packets, bit with_resets, bit skew = 0);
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
    v.ready = start + 3 * n;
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
            fc_delay = urand(4);
            if (fc_delay == 0 && last_fc[l] == cycle) fc_delay = 1;
            last_fc[l] = cycle + fc_delay;
            bad = urand(100) < 5;
            tag = send(l, v.kind, v.ch, v.session, v.seq, v.count, bad, fc_delay);
            line_free[l] = cycle + fc_delay + ((fc_delay == 0) ? 1 : 0) + urand(3);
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
        if (urand(100) < drop_pct[l]) continue;
        bad = urand(100) < 5;
        if (bad) begin
          corrupt = urand(6);
          if (corrupt == 0) v.seq = {rnd(), rnd()} & model.mask(v.ch);
          else if (corrupt == 1 && v.kind == KIND_DATA) v.count = urand(65536);
          else if (corrupt == 2) v.session = {48'h0, rnd()};
        end
        fc_delay = urand(5);
        if (fc_delay == 0 && last_fc[l] == cycle) fc_delay = 1;
        last_fc[l] = cycle + fc_delay;
        tag = send(l, v.kind, v.ch, v.session, v.seq, v.count, bad, fc_delay);
        line_free[l] = cycle + fc_delay + ((fc_delay == 0) ? 1 : 0) + urand(3);
      end
    end
    tick();
  end
  quiesce_next = 0;
  drain();
  for (int i = 0; i < channels.size(); i++) check_stat(channels[i]);
endtask

// Recovery-line filter and the session read port.
task automatic test_rec_filter();
  // no request open: a reply is discarded and counted, a heartbeat is not filtered
  req_chan_open[7] = 0;
  model.rec_open[7] = 0;
  data(LREC, 7, S3, 100, 2);
  expect_dec(LREC, ACT_DISCARD);
  idle(15);
  send_heartbeat(LREC, 7, S3, 100);
  idle(15);

  // a request open: the reply is the channel's first packet
  req_chan_open[7] = 1;
  model.rec_open[7] = 1;
  data(LREC, 7, S3, 100, 2);
  expect_dec(LREC, ACT_DIRECT, 100, 0, 3'b110);
  idle(15);

  // unsolicited replies allowed while no request is open
  req_chan_open[7] = 0;
  model.rec_open[7] = 0;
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
  sess_rd_channel = 7;
  tick();
  tick();
  checks++;
  if (sess_rd_session !== S3) fail($sformatf("session read %h, expected %h", sess_rd_session, S3));
  req_chan_open = '1;
  model.rec_open = '1;
  if (model.total_unmatched != 1)
    fail($sformatf("model counted %0d unmatched replies, expected 1", model.total_unmatched));
endtask

task automatic send_heartbeat(int line, int ch, bit [79:0] session, longint unsigned seq);
  bit [3:0] tag;
  tag = send(line, KIND_HEARTBEAT, ch, session, seq, 0, 0, 0);
endtask

task automatic run_test(string name);
  case (name)
    "arb_decide": test_decide();
    "arb_rec_filter": test_rec_filter();
    "arb_same_cycle": test_same_cycle();
    "arb_check_meet": test_check_meet();
    "arb_partial_cancel": test_partial_cancel();
    "arb_session_lag": test_session_lag();
    "arb_corrupt": test_corrupt();
    "arb_wrap": test_wrap();
    "arb_heartbeat": test_heartbeat();
    "arb_chan_reset": test_chan_reset();
    "arb_quiesce": test_quiesce();
    "arb_random_1": test_random(3000, 0);
    "arb_random_2": test_random(3000, 0);
    "arb_random_3": test_random(3000, 0);
    "arb_random_reset": test_random(4000, 1);
    "arb_random_skew": test_random(4000, 0, 1);
    default: fail({"unknown test ", name});
  endcase
endtask
