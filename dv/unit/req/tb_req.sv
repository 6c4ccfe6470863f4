// Designer smoke testbench of hfh_gap driving hfh_req, with a stand-in hold unit.

`timescale 1ns / 1ps

module tb_req;

  `include "hfh_defs.vh"

  localparam int CHANNELS = 64;
  localparam int FX_EV_W = HFH_FX_EV_N * HFH_EV_CNT_W;
  localparam int FRAME_BYTES = 62;
  localparam int LATENCY_TARGET = 32;  // first beat within 32 cycles of the decision
  localparam int TAKE_TO_FIRST = 2;  // request taken to first beat, first requests
  localparam int TAKE_TO_RETRY = 3;  // request taken to first beat, retries

  // CLOCK AND RESET
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cyc = 0;
  longint max_cycles = 400000;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (cyc > max_cycles) begin
      fail($sformatf("watchdog at cycle %0d", cyc));
      finish_test();
    end
  end

  // SETTINGS
  logic                               clear = 1'b0;
  logic                               quiesce = 1'b0;
  logic [               CHANNELS-1:0] chan_fec = '0;
  logic [             CHANNELS*3-1:0] chan_prof = '0;
  logic [HFH_PROFILES*HFH_PROF_W-1:0] prof;
  logic [                       15:0] skew_window = 16'd20;
  logic [                       23:0] fec_wait = 24'd600;
  logic [                       23:0] gap_timeout = 24'd60000;
  logic [                        3:0] retry_limit = 4'd3;
  logic [                       23:0] req_retry = 24'd700;
  logic [                       15:0] req_rate = 16'd40;
  logic [                       23:0] hold_timeout = 24'd90000;
  logic [                       47:0] src_mac = 48'h02_00_00_00_00_01;
  logic [                       47:0] dst_mac = 48'h00_1B_21_AA_BB_CC;
  logic [                       31:0] src_addr = 32'hC0A8_0102;
  logic [                       15:0] src_port = 16'd40000;
  logic [                      255:0] server_addr;
  logic [                      127:0] server_port;

  // Profile p has sequence width p + 1 bytes, so profile 7 is MoldUDP64's 8.
  initial begin
    prof = '0;
    for (int p = 0; p < HFH_PROFILES; p++) begin
      prof[p*HFH_PROF_W+HFH_PF_SEQ_W+:4] = 4'(p + 1);
      server_addr[p*32+:32] = 32'h0A00_0001 + 32'(p);
      server_port[p*16+:16] = 16'(5000 + p);
    end
    for (int ch = 0; ch < CHANNELS; ch++) chan_prof[ch*3+:3] = 3'd7;
  end

  // STAND-IN HOLD AND FEC
  logic                rng_valid = 1'b0;
  logic [         1:0] rng_kind = '0;
  logic [         5:0] rng_channel = '0;
  logic [         1:0] rng_slot = '0;
  logic [        63:0] rng_first = '0;
  logic [        63:0] rng_end = '0;
  logic                rng_force_valid = 1'b0;
  logic [         5:0] rng_force_channel = '0;
  logic [CHANNELS-1:0] fec_busy = '0;
  logic                fec_fail_valid = 1'b0;
  logic [         5:0] fec_fail_channel = '0;

  // GAP TO REQ
  logic                gap_req_valid;
  logic                gap_req_ready;
  logic [         5:0] gap_req_channel;
  logic [         1:0] gap_req_slot;
  logic [        63:0] gap_req_first;
  logic [        15:0] gap_req_count;
  logic                gap_req_retry;
  logic                gap_rel_valid;
  logic                gap_rel_ready = 1'b1;
  logic [         5:0] gap_rel_channel;
  logic [         1:0] gap_rel_slot;
  logic [         1:0] gap_rel_reason;

  // REQ PORTS
  logic [         5:0] sess_rd_channel;
  logic [        79:0] sess_rd_session;
  logic                rec_hdr_valid = 1'b0;
  logic [         2:0] rec_hdr_kind = '0;
  logic [         5:0] rec_hdr_channel = '0;
  logic                rec_dec_valid = 1'b0;
  logic [         1:0] rec_dec_action = '0;
  logic [CHANNELS-1:0] req_chan_open;
  logic [        63:0] m_req_tdata;
  logic [         7:0] m_req_tkeep;
  logic                m_req_tlast;
  logic                m_req_tvalid;
  logic                m_req_tready = 1'b1;
  logic                req_idle;
  logic [ FX_EV_W-1:0] req_event;
  logic                chan_rst_valid = 1'b0;
  logic [         5:0] chan_rst_channel = '0;

  hfh_gap u_gap (
      .clk              (clk),
      .rst_n            (rst_n),
      .clear            (clear),
      .rng_valid        (rng_valid),
      .rng_kind         (rng_kind),
      .rng_channel      (rng_channel),
      .rng_slot         (rng_slot),
      .rng_first        (rng_first),
      .rng_end          (rng_end),
      .rng_force_valid  (rng_force_valid),
      .rng_force_channel(rng_force_channel),
      .rng_force_keep(1'b0),
      .fec_busy         (fec_busy),
      .fec_fail_valid   (fec_fail_valid),
      .fec_fail_channel (fec_fail_channel),
      .gap_req_valid    (gap_req_valid),
      .gap_req_ready    (gap_req_ready),
      .gap_req_channel  (gap_req_channel),
      .gap_req_slot     (gap_req_slot),
      .gap_req_first    (gap_req_first),
      .gap_req_count    (gap_req_count),
      .gap_req_retry    (gap_req_retry),
      .gap_rel_valid    (gap_rel_valid),
      .gap_rel_ready    (gap_rel_ready),
      .gap_rel_channel  (gap_rel_channel),
      .gap_rel_slot     (gap_rel_slot),
      .gap_rel_reason   (gap_rel_reason),
      .csr_chan_fec     (chan_fec),
      .csr_chan_prof    (chan_prof),
      .csr_prof         (prof),
      .csr_skew_window  (skew_window),
      .csr_fec_wait     (fec_wait),
      .csr_gap_timeout  (gap_timeout),
      .csr_retry_limit  (retry_limit),
      .csr_req_retry    (req_retry),
      .csr_hold_timeout (hold_timeout)
  );

  hfh_req u_req (
      .clk                (clk),
      .rst_n              (rst_n),
      .clear              (clear),
      .quiesce            (quiesce),
      .gap_req_valid      (gap_req_valid),
      .gap_req_ready      (gap_req_ready),
      .gap_req_channel    (gap_req_channel),
      .gap_req_slot       (gap_req_slot),
      .gap_req_first      (gap_req_first),
      .gap_req_count      (gap_req_count),
      .gap_req_retry      (gap_req_retry),
      .rng_valid          (rng_valid),
      .rng_kind           (rng_kind),
      .rng_channel        (rng_channel),
      .rng_slot           (rng_slot),
      .chan_rst_valid     (chan_rst_valid),
      .chan_rst_channel   (chan_rst_channel),
      .chan_clear_valid   (1'b0),
      .chan_clear_channel (6'd0),
      .sess_rd_channel    (sess_rd_channel),
      .sess_rd_session    (sess_rd_session),
      .rec_hdr_valid      (rec_hdr_valid),
      .rec_hdr_kind       (rec_hdr_kind),
      .rec_hdr_channel    (rec_hdr_channel),
      .rec_dec_valid      (rec_dec_valid),
      .rec_dec_action     (rec_dec_action),
      .req_chan_open      (req_chan_open),
      .m_req_tdata        (m_req_tdata),
      .m_req_tkeep        (m_req_tkeep),
      .m_req_tlast        (m_req_tlast),
      .m_req_tvalid       (m_req_tvalid),
      .m_req_tready       (m_req_tready),
      .req_idle           (req_idle),
      .req_event          (req_event),
      .csr_chan_prof      (chan_prof),
      .csr_req_src_mac    (src_mac),
      .csr_req_dst_mac    (dst_mac),
      .csr_req_src_addr   (src_addr),
      .csr_req_src_port   (src_port),
      .csr_req_server_addr(server_addr),
      .csr_req_server_port(server_port),
      .csr_req_rate       (req_rate),
      .csr_req_retry      (req_retry)
  );

  // Session of channel ch: ten bytes 0xS0+ch, one cycle after the channel
  always @(posedge clk) begin
    for (int b = 0; b < 10; b++) sess_rd_session[b*8+:8] <= 8'(8'h50 + 8'(b) + 8'(sess_rd_channel));
  end

  // RESULT
  int    errors = 0;
  string first_error = "";
  string res_file = "";
  string test_name = "";

  function automatic void fail(string msg);
    if (errors == 0) first_error = msg;
    errors++;
    $display("[%0d] ERROR %s", cyc, msg);
  endfunction

  task automatic finish_test();
    int fd;
    if (res_file != "") begin
      fd = $fopen(res_file, "w");
      if (errors == 0) $fdisplay(fd, "PASS");
      else $fdisplay(fd, "FAIL %s (%0d errors)", first_error, errors);
      $fclose(fd);
    end
    $display("%s: %s after %0d cycles, %0d errors", test_name, errors == 0 ? "PASS" : "FAIL", cyc,
             errors);
    $finish;
  endtask

  // RANGE MODEL
  // Each open slot: bounds, and the cycles of its requests and its release.
  typedef struct {
    bit          used;
    logic [63:0] first;
    logic [63:0] last_end;
    longint      real_cycle;
    int          requests;
    longint      request_cycle[$];
    bit          released;
    logic [1:0]  reason;
    longint      release_cycle;
  } slot_t;

  slot_t  slots                                                                           [256];
  int     frames = 0;
  int     requests_counted = 0;
  int     retries_counted = 0;
  int     replies_counted = 0;
  int     late_counted = 0;
  int     released_counted = 0;
  longint declared_cycle                                                                  [256];
  int     worst_first_beat = 0;  // decision to first beat, over every first request
  int     worst_last_beat = 0;  // decision to last beat
  int     latency_samples = 0;
  bit     m_req_tready_always = 1'b1;  // latency target applies only without backpressure
  localparam int MIN_SPACING = 8;  // first beat to first beat, frames back to back

  function automatic int index_of(int ch, int slot);
    return ch * 4 + slot;
  endfunction

  task automatic range_event(int kind, int ch, int slot, logic [63:0] first, logic [63:0] last_end);
    rng_valid   = 1'b1;
    rng_kind    = 2'(kind);
    rng_channel = 6'(ch);
    rng_slot    = 2'(slot);
    rng_first   = first;
    rng_end     = last_end;
    @(negedge clk);
    rng_valid = 1'b0;
  endtask

  task automatic open_range(int ch, int slot, logic [63:0] first, logic [63:0] last_end);
    automatic int i = index_of(ch, slot);
    slots[i].used          = 1'b1;
    slots[i].first         = first;
    slots[i].last_end      = last_end;
    slots[i].requests      = 0;
    slots[i].released      = 1'b0;
    slots[i].request_cycle = {};
    range_event(HFH_RNG_OPEN, ch, slot, first, last_end);
    slots[i].real_cycle = cyc;
    range_event(HFH_RNG_REAL, ch, slot, first, last_end);
  endtask

  task automatic close_range(int ch, int slot);
    slots[index_of(ch, slot)].used = 1'b0;
    range_event(HFH_RNG_CLOSE, ch, slot, '0, '0);
  endtask

  // The stand-in hold closes a released range a few cycles later.
  logic [7:0] release_queue[$];

  always @(posedge clk) begin
    if (rst_n && gap_rel_valid && gap_rel_ready) begin
      automatic int i = {gap_rel_channel, gap_rel_slot};
      if (!slots[i].used) fail($sformatf("release of unused slot %0d", i));
      slots[i].released      = 1'b1;
      slots[i].reason        = gap_rel_reason;
      slots[i].release_cycle = cyc;
      release_queue.push_back(8'(i));
    end
  end

  initial begin
    forever begin
      @(negedge clk);
      if (release_queue.size() != 0 && !rng_valid) begin
        automatic int i = release_queue.pop_front();
        if (slots[i].used) close_range(i / 4, i % 4);
      end
    end
  end

  // PORT TIMING
  // Cycles of REAL events and of transfers on both ports, against the bounds of the
  // gap unit note: a timer of V cycles acts V to V + 260 cycles after its start, and
  // gap_req_valid follows the decision by 2 cycles.
  localparam int LATE = 260;
  longint real_at     [256];
  longint request_at  [256];
  longint first_req_at[256];
  longint release_at  [256];

  always @(posedge clk) begin
    if (rst_n && rng_valid && rng_kind == HFH_RNG_REAL) real_at[{rng_channel, rng_slot}] <= cyc;
    if (rst_n && gap_req_valid && gap_req_ready) begin
      request_at[{gap_req_channel, gap_req_slot}] <= cyc;
      if (!gap_req_retry) first_req_at[{gap_req_channel, gap_req_slot}] <= cyc;
    end
    if (rst_n && gap_rel_valid && gap_rel_ready) release_at[{gap_rel_channel, gap_rel_slot}] <= cyc;
  end

  task automatic check_window(string what, longint from, longint to, longint value);
    if (to - from < value || to - from > value + LATE + 3)
      fail($sformatf("%s after %0d cycles, timer %0d", what, to - from, value));
  endtask

  // Declarations, for the latency figure
  always @(posedge clk) begin
    if (rst_n && u_gap.gap_req_decide_valid)
      declared_cycle[{u_gap.gap_req_decide_channel, u_gap.gap_req_decide_slot}] <= cyc;
  end

  // FRAME CAPTURE
  // Every frame is checked byte by byte against its request.
  byte           frame                                                            [$];
  longint        frame_start;
  longint        accepted_at;  // cycle the request of the current frame was taken
  logic   [ 5:0] request_channel_q                                                [$];
  logic   [ 1:0] request_slot_q                                                   [$];
  logic          request_retry_q                                                  [$];
  logic   [63:0] request_first_q                                                  [$];
  logic   [15:0] request_count_q                                                  [$];
  longint        accept_cycle_q                                                   [$];

  always @(posedge clk) begin
    if (rst_n && gap_req_valid && gap_req_ready) begin
      request_channel_q.push_back(gap_req_channel);
      request_slot_q.push_back(gap_req_slot);
      request_retry_q.push_back(gap_req_retry);
      request_first_q.push_back(gap_req_first);
      request_count_q.push_back(gap_req_count);
      accept_cycle_q.push_back(cyc);
    end
  end

  function automatic logic [15:0] word_at(int offset);
    return {frame[offset], frame[offset+1]};
  endfunction

  task automatic check_frame();
    logic [ 5:0] ch;
    logic [ 1:0] slot;
    logic        retry;
    logic [63:0] first;
    logic [15:0] count;
    logic [31:0] sum;
    int          i;
    if (request_channel_q.size() == 0) begin
      fail("frame without a request");
      return;
    end
    ch    = request_channel_q.pop_front();
    slot  = request_slot_q.pop_front();
    retry = request_retry_q.pop_front();
    first = request_first_q.pop_front();
    count = request_count_q.pop_front();
    i     = index_of(ch, slot);
    frames++;
    if (frame.size() != FRAME_BYTES) fail($sformatf("frame of %0d bytes", frame.size()));
    for (int b = 0; b < 6; b++) begin
      if (frame[b] != dst_mac[47-8*b-:8]) fail("destination MAC");
      if (frame[6+b] != src_mac[47-8*b-:8]) fail("source MAC");
    end
    if (word_at(12) != 16'h0800) fail("EtherType");
    if (frame[14] != 8'h45 || word_at(16) != 16'd48 || frame[23] != 8'd17)
      fail("IPv4 version, length or protocol");
    sum = 0;
    for (int b = 14; b < 34; b += 2) sum += word_at(b);
    sum = (sum & 32'hFFFF) + (sum >> 16);
    sum = (sum & 32'hFFFF) + (sum >> 16);
    if (sum != 32'hFFFF) fail($sformatf("IPv4 header checksum, sum %h", sum));
    if ({word_at(26), word_at(28)} != src_addr) fail("source address");
    if ({word_at(30), word_at(32)} != server_addr[7*32+:32]) fail("server address");
    if (word_at(34) != src_port || word_at(36) != server_port[7*16+:16]) fail("UDP ports");
    if (word_at(38) != 16'd28 || word_at(40) != 16'd0) fail("UDP length or checksum");
    for (int b = 0; b < 10; b++)
      if (frame[42+b] != 8'(8'h50 + 8'(b) + 8'(ch))) fail($sformatf("session byte %0d", b));
    for (int b = 0; b < 8; b++) if (frame[52+b] != first[63-8*b-:8]) fail("first sequence");
    if (word_at(60) != count) fail("count");
    if (!slots[i].used) fail($sformatf("frame for closed slot %0d", i));
    if (first != slots[i].first)
      fail($sformatf("slot %0d first %0d, range %0d", i, first, slots[i].first));
    if (count != 16'(slots[i].last_end - slots[i].first))
      fail($sformatf("slot %0d count %0d", i, count));
    if (retry != (slots[i].requests != 0)) fail($sformatf("slot %0d retry flag %0d", i, retry));
    if (slots[i].requests != 0 && frame_start - slots[i].request_cycle[$] < req_retry)
      fail($sformatf(
           "slot %0d retry %0d cycles after the last request",
           i,
           frame_start - slots[i].request_cycle[$]
           ));
    if (!retry && m_req_tready_always && req_rate <= MIN_SPACING) begin
      automatic int first_beat = int'(frame_start - declared_cycle[i]);
      automatic int last_beat = int'(cyc - declared_cycle[i]);
      latency_samples++;
      if (first_beat > worst_first_beat) worst_first_beat = first_beat;
      if (last_beat > worst_last_beat) worst_last_beat = last_beat;
      if (first_beat > LATENCY_TARGET)
        fail($sformatf("slot %0d: first beat %0d cycles after the decision", i, first_beat));
    end
    slots[i].requests++;
    slots[i].request_cycle.push_back(frame_start);
  endtask

  always @(posedge clk) begin
    if (rst_n && m_req_tvalid && m_req_tready) begin
      if (frame.size() == 0) begin
        frame_start = cyc;
        if (accept_cycle_q.size() == 0) fail("first beat without a request");
        else begin
          accepted_at = accept_cycle_q.pop_front();
          if (m_req_tready_always &&
              cyc - accepted_at != (request_retry_q[0] ? TAKE_TO_RETRY : TAKE_TO_FIRST))
            fail($sformatf("first beat %0d cycles after the request was taken", cyc - accepted_at));
        end
      end
      for (int b = 0; b < 8; b++) if (m_req_tkeep[b]) frame.push_back(m_req_tdata[8*b+:8]);
      if (m_req_tlast) begin
        check_frame();
        frame = {};
      end
    end
  end

  // Counter events
  always @(posedge clk) begin
    if (rst_n) begin
      requests_counted += int'(req_event[HFH_FX_EV_REQUESTS*3+:3]);
      retries_counted += int'(req_event[HFH_FX_EV_RETRIES*3+:3]);
      replies_counted += int'(req_event[HFH_FX_EV_REPLIES*3+:3]);
      late_counted += int'(req_event[HFH_FX_EV_REPLIES_LATE*3+:3]);
      released_counted += int'(gap_rel_valid && gap_rel_ready);
    end
  end

  task automatic idle(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // Tasks drive at the falling edge, so a wait ends there too.
  task automatic wait_frames(int count);
    wait (frames == count);
    @(negedge clk);
  endtask

  // A recovery-line header and its decision two cycles later
  task automatic reply(int ch, logic [1:0] action);
    rec_hdr_valid   = 1'b1;
    rec_hdr_kind    = HFH_KIND_DATA;
    rec_hdr_channel = 6'(ch);
    @(negedge clk);
    rec_hdr_valid = 1'b0;
    @(negedge clk);
    rec_dec_valid  = 1'b1;
    rec_dec_action = action;
    @(negedge clk);
    rec_dec_valid = 1'b0;
  endtask

  // TESTS
  // One range: request, two retries at REQ_RETRY or more, then a release for retries.
  task automatic test_retries();
    longint previous;
    open_range(3, 0, 64'd100, 64'd110);
    wait_frames(1);
    check_window("first request", real_at[12], first_req_at[12], skew_window);
    previous = request_at[12];
    wait_frames(2);
    check_window("retry", previous, request_at[12], req_retry);
    previous = request_at[12];
    wait_frames(3);
    check_window("second retry", previous, request_at[12], req_retry);
    idle(1500);
    check_window("release for retries", request_at[12], release_at[12], req_retry);
    if (slots[index_of(3, 0)].requests != 3)
      fail($sformatf("%0d requests, expected 3", slots[index_of(3, 0)].requests));
    if (!slots[index_of(3, 0)].released || slots[index_of(3, 0)].reason != HFH_REL_RETRIES)
      fail("no release for retries");
    if (requests_counted != 3 || retries_counted != 2) fail("REQUESTS or RETRIES events");
    if (released_counted != 1) fail("RANGES_RELEASED event");
  endtask

  // A reply fills the range after the first request, then a late copy of the reply.
  task automatic test_replies();
    open_range(9, 2, 64'hFFFF_FFFF_FFFF_FFF0, 64'h5);
    wait_frames(1);
    idle(5);
    if (!req_chan_open[9]) fail("channel 9 not open after its request");
    reply(9, HFH_ACT_DIRECT);
    close_range(9, 2);
    idle(2);
    if (!req_chan_open[9]) fail("closed request of channel 9 does not linger");
    reply(9, HFH_ACT_DISCARD);
    idle(3);
    if (req_chan_open[9]) fail("late reply did not close channel 9");
    reply(9, HFH_ACT_DISCARD);
    idle(2000);
    if (frames != 1) fail($sformatf("%0d frames after the range closed", frames));
    if (replies_counted != 1 || late_counted != 1)
      fail($sformatf("REPLIES %0d REPLIES_LATE %0d", replies_counted, late_counted));
    if (released_counted != 0) fail("release of a filled range");

    // A request that was never answered lingers, then expires
    open_range(10, 1, 64'd7, 64'd8);
    wait_frames(2);
    close_range(10, 1);
    idle(2 * 700 + 10);
    if (req_chan_open[10]) fail("lingering request of channel 10 never expired");
  endtask

  // FEC wait, a FEC failure, and a release for the gap timeout
  task automatic test_policy();
    chan_fec[5] = 1'b1;
    fec_busy[5] = 1'b1;
    open_range(5, 1, 64'd1000, 64'd1004);
    idle(600);
    if (frames != 0) fail("request while waiting for FEC");
    idle(700);
    if (frames != 1) fail("no request after FEC_WAIT");
    close_range(5, 1);

    open_range(5, 3, 64'd2000, 64'd2001);
    idle(200);
    fec_fail_valid   = 1'b1;
    fec_fail_channel = 6'd5;
    @(negedge clk);
    fec_fail_valid = 1'b0;
    idle(400);
    if (frames != 2) fail("no request after a FEC failure");
    close_range(5, 3);

    // Gap timeout while requested
    gap_timeout = 24'd1000;
    retry_limit = 4'd15;
    open_range(6, 0, 64'd30, 64'd40);
    idle(1600);
    if (!slots[index_of(6, 0)].released || slots[index_of(6, 0)].reason != HFH_REL_TIMEOUT)
      fail("no release for the gap timeout");
    check_window("gap timeout", first_req_at[24] - 2, release_at[24], gap_timeout);

    // A hold timeout shorter than the skew window waits for the declaration
    retry_limit  = 4'd3;
    skew_window  = 16'd300;
    hold_timeout = 24'd10;
    open_range(6, 2, 64'd70, 64'd80);
    idle(800);
    if (!slots[index_of(6, 2)].released || slots[index_of(6, 2)].reason != HFH_REL_TIMEOUT)
      fail("no release for the hold timeout");
    check_window("hold timeout at the declaration", real_at[26], release_at[26], skew_window);
    if (slots[index_of(6, 2)].requests != 0) fail("request of a range past its hold timeout");
    skew_window  = 16'd20;
    hold_timeout = 24'd90000;

    // Retry limit 0 releases at the declaration
    retry_limit  = 4'd0;
    open_range(6, 1, 64'd50, 64'd60);
    idle(600);
    if (!slots[index_of(6, 1)].released || slots[index_of(6, 1)].reason != HFH_REL_RETRIES)
      fail("retry limit 0 did not release");
    if (slots[index_of(6, 1)].requests != 0) fail("request with retry limit 0");
  endtask

  // Forced release of the oldest real range
  task automatic test_force();
    longint force_cycle;
    skew_window = 16'd5000;
    open_range(7, 2, 64'd10, 64'd20);
    open_range(7, 0, 64'd30, 64'd40);
    open_range(7, 1, 64'd5, 64'd8);
    idle(10);
    force_cycle       = cyc;
    rng_force_valid   = 1'b1;
    rng_force_channel = 6'd7;
    @(negedge clk);
    rng_force_valid = 1'b0;
    idle(10);
    if (release_at[30] - force_cycle != 5)
      fail($sformatf("release %0d cycles after the force, expected 5", release_at[30] - force_cycle
           ));
    if (!slots[index_of(7, 2)].released || slots[index_of(7, 2)].reason != HFH_REL_OVERFLOW)
      fail("oldest range not released on force");
    if (slots[index_of(7, 0)].released || slots[index_of(7, 1)].released)
      fail("younger range released on force");
    rng_force_valid = 1'b1;
    @(negedge clk);
    rng_force_valid = 1'b0;
    idle(10);
    if (!slots[index_of(7, 0)].released) fail("second force did not release the next range");

    // A force two cycles after a REAL of its channel sees that range
    open_range(8, 3, 64'd50, 64'd60);
    @(negedge clk);
    rng_force_valid   = 1'b1;
    rng_force_channel = 6'd8;
    @(negedge clk);
    rng_force_valid = 1'b0;
    idle(10);
    if (!slots[index_of(8, 3)].released || slots[index_of(8, 3)].reason != HFH_REL_OVERFLOW)
      fail("force two cycles after a REAL released nothing");

    // A force two cycles after the close of the oldest range releases the next one
    open_range(9, 0, 64'd10, 64'd20);
    open_range(9, 1, 64'd30, 64'd40);
    idle(5);
    close_range(9, 0);
    @(negedge clk);
    rng_force_valid   = 1'b1;
    rng_force_channel = 6'd9;
    @(negedge clk);
    rng_force_valid = 1'b0;
    idle(10);
    if (!slots[index_of(9, 1)].released || slots[index_of(9, 1)].reason != HFH_REL_OVERFLOW)
      fail("force two cycles after a close released nothing");

    // A force in the same cycle as a REAL, with the channel's other range older
    open_range(10, 2, 64'd10, 64'd20);
    idle(5);
    range_event(HFH_RNG_OPEN, 10, 0, 64'd30, 64'd40);
    slots[index_of(10, 0)].used = 1'b1;
    rng_force_valid   = 1'b1;
    rng_force_channel = 6'd10;
    range_event(HFH_RNG_REAL, 10, 0, 64'd30, 64'd40);
    rng_force_valid = 1'b0;
    idle(10);
    if (!slots[index_of(10, 2)].released || slots[index_of(10, 0)].released)
      fail("force with a REAL in its cycle did not release the older range");
  endtask

  // Several ranges at once without backpressure: frames exactly REQ_RATE apart, or 8
  // cycles when REQ_RATE is shorter, because frames follow back to back

  task automatic test_rate();
    longint starts[$];
    for (int rate = 1; rate <= 41; rate += 8) begin
      req_rate = 16'(rate);
      starts   = {};
      // The scan reaches slot 160 some 60 cycles later, after every skew window ended,
      // so all six ranges are declared in one pass.
      wait (u_gap.u_scan.scan_q == 8'd100);
      @(negedge clk);
      for (int ch = 40; ch < 46; ch++) open_range(ch, 0, 64'(ch * 10), 64'(ch * 10 + 4));
      for (int n = 0; n < 6; n++) begin
        wait_frames(frames + 1);
        starts.push_back(frame_start);
      end
      for (int n = 1; n < 6; n++)
      if (starts[n] - starts[n-1] != ((rate > MIN_SPACING) ? rate : MIN_SPACING))
        fail($sformatf("frames %0d cycles apart, REQ_RATE %0d", starts[n] - starts[n-1], rate));
      for (int ch = 40; ch < 46; ch++) close_range(ch, 0);
      idle(100);
    end
  endtask

  // Every slot at once with backpressure: nothing lost, rate kept by the checker
  task automatic test_load();
    m_req_tready_always = 1'b0;
    retry_limit = 4'd2;
    req_retry = 24'd3000;
    req_rate = 16'd30;
    fork
      forever begin
        @(negedge clk);
        m_req_tready = ($urandom_range(3) != 0);
      end
    join_none
    for (int ch = 0; ch < CHANNELS; ch++)
      for (int s = 0; s < 4; s++)
        open_range(ch, s, 64'(ch * 1000 + s * 100), 64'(ch * 1000 + s * 100 + 1 + s));
    wait_frames(512);
    idle(100);
    for (int i = 0; i < 256; i++)
      if (slots[i].requests != 2) fail($sformatf("slot %0d: %0d requests", i, slots[i].requests));
    idle(5000);
    if (released_counted != 256)
      fail($sformatf("%0d ranges released, expected 256", released_counted));
    if (frames != 512) fail($sformatf("%0d frames, expected 512", frames));
  endtask

  // Ranges of several channels declared together, with REQ_RATE 0 and the output
  // ready. Each round makes the ranges real in consecutive event cycles and starts at
  // a different point of the scan. The worst case over every first request is
  // written for make req-latency.
  task automatic test_latency();
    int fd;
    string path;
    req_rate    = 16'd0;
    retry_limit = 4'd1;
    req_retry   = 24'd5000;
    for (int round = 0; round < 12; round++) begin
      idle(37 * round % 256);
      if (round % 3 == 0) begin
        // six channels, slot 0, four scan positions apart
        for (int ch = 16; ch < 22; ch++) open_range(ch, 0, 64'(ch * 100), 64'(ch * 100 + 3));
      end else if (round % 3 == 1) begin
        // four ranges on neighbouring scan positions of two channels
        open_range(40, 2, 64'd100, 64'd105);
        open_range(40, 3, 64'd200, 64'd205);
        open_range(41, 0, 64'd300, 64'd305);
        open_range(41, 1, 64'd400, 64'd405);
      end else begin
        // four channels on random slots
        for (int n = 0; n < 4; n++)
          open_range(48 + n * 3, $urandom_range(3), 64'(n * 1000), 64'(n * 1000 + 9));
      end
      idle(2000);
      for (int i = 0; i < 256; i++) if (slots[i].used) close_range(i / 4, i % 4);
      idle(100);
    end
    if (latency_samples < 40) fail($sformatf("only %0d requests measured", latency_samples));
    $display("decision to first beat: max %0d cycles, to last beat: max %0d, over %0d requests",
             worst_first_beat, worst_last_beat, latency_samples);
    if ($value$plusargs("latency=%s", path)) begin
      fd = $fopen(path, "w");
      $fdisplay(fd, "max %0d\nlast %0d\nsamples %0d", worst_first_beat, worst_last_beat,
                latency_samples);
      $fclose(fd);
    end
  endtask

  // Datapath reset in the middle of a frame: the frame finishes, no new one starts.
  task automatic test_reset();
    int count;
    m_req_tready_always = 1'b0;
    for (int ch = 0; ch < 4; ch++) open_range(ch, 0, 64'(ch), 64'(ch + 3));
    wait (m_req_tvalid);
    @(negedge clk);
    m_req_tready = 1'b0;
    quiesce      = 1'b1;
    idle(20);
    m_req_tready = 1'b1;
    wait (req_idle);
    count = frames;
    idle(200);
    if (frames != count) fail("frame started during quiesce");
    clear = 1'b1;
    idle(16);
    clear   = 1'b0;
    quiesce = 1'b0;
    for (int i = 0; i < 256; i++) slots[i].used = 1'b0;
    request_channel_q = {};
    request_slot_q = {};
    request_retry_q = {};
    request_first_q = {};
    request_count_q = {};
    accept_cycle_q = {};
    idle(2000);
    if (frames != count) fail("frame after the clear with no range");
    if (req_chan_open != 0) fail("outstanding requests after the clear");

    // Access in the first cycle after the clear, and a channel reset withdrawing
    count = frames;
    open_range(12, 3, 64'd77, 64'd79);
    wait_frames(count + 1);
    if (!req_chan_open[12]) fail("channel 12 not open");
    chan_rst_valid   = 1'b1;
    chan_rst_channel = 6'd12;
    @(negedge clk);
    chan_rst_valid = 1'b0;
    idle(2);
    if (req_chan_open[12]) fail("channel reset did not withdraw");

    // Hardware reset in the middle of a frame, then a range in the first cycle after it
    close_range(12, 3);
    for (int ch = 20; ch < 24; ch++) open_range(ch, 1, 64'(ch), 64'(ch + 2));
    wait (m_req_tvalid);
    @(negedge clk);
    frame = {};
    rst_n = 1'b0;
    idle(3);
    if (m_req_tvalid || gap_req_valid || gap_rel_valid || req_chan_open != 0)
      fail("outputs active in reset");
    rst_n = 1'b1;
    for (int i = 0; i < 256; i++) slots[i].used = 1'b0;
    request_channel_q = {};
    request_slot_q = {};
    request_retry_q = {};
    request_first_q = {};
    request_count_q = {};
    accept_cycle_q = {};
    count = frames;
    open_range(30, 2, 64'd500, 64'd510);
    wait_frames(count + 1);
    if (slots[index_of(30, 2)].requests != 1) fail("no request after the hardware reset");
  endtask

  // MAIN
  initial begin
    int seed = 1;
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("res=%s", res_file));
    void'($value$plusargs("seed=%d", seed));
    process::self().srandom(seed);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    case (test_name)
      "req_retries": test_retries();
      "req_replies": test_replies();
      "req_policy":  test_policy();
      "req_force":   test_force();
      "req_load":    test_load();
      "req_rate":    test_rate();
      "req_reset":   test_reset();
      "req_latency": test_latency();
      default:       fail($sformatf("unknown test '%s'", test_name));
    endcase
    idle(20);
    finish_test();
  end

endmodule
