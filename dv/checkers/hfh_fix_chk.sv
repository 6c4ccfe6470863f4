// Handshake, read-ahead and release assertions for hfh_fix.

module hfh_fix_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         clear,
    input logic         quiesce,
    // Released header and beats
    input logic         hdr_valid,
    input logic         hdr_ready,
    input logic [243:0] hdr_fields,
    input logic         beat_valid,
    input logic         beat_ready,
    input logic [ 63:0] beat_data,
    input logic [  7:0] beat_keep,
    input logic         beat_first,
    input logic         beat_last,
    // Packet under release
    input logic [ 15:0] rel_len,
    input logic [ 31:0] rel_crc,
    input logic         rel_sending,
    // Syndrome and suspect reads
    input logic         syn_rd_valid,
    input logic [  1:0] syn_rd_slot,
    input logic         sus_rd_valid,
    input logic         sus_rd_ready,
    input logic [ 11:0] sus_rd_request,
    input logic [  2:0] sus_outstanding,
    input logic [  2:0] sus_stale,
    // Slots
    input logic [  3:0] slot_job_valid,
    input logic [  3:0] slot_abandon,
    input logic         slot_done_valid,
    input logic [  1:0] slot_done_slot,
    input logic         buf_free_valid,
    input logic [  1:0] buf_free_slot,
    input logic         buf_free_buf,
    input logic [  7:0] buf_busy,
    input logic         fail_valid,
    input logic         idle
);

  // HANDSHAKES
  a_hdr_hold :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      (hdr_valid && !hdr_ready) |=> (hdr_valid && $stable(
      hdr_fields
  )))
  else $error("%m: header offer dropped or changed before it was taken");

  a_beat_hold :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      (beat_valid && !beat_ready) |=>
      (beat_valid && $stable(
      {beat_data, beat_keep, beat_first, beat_last}
  )))
  else $error("%m: beat dropped or changed before it was taken");

  a_beat_keep :
  assert property (@(posedge clk) disable iff (!rst_n) (beat_valid && !beat_last) |->
      beat_keep == 8'hFF)
  else $error("%m: partial keep %02x on a beat that is not the last", beat_keep);

  a_sus_hold :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      (sus_rd_valid && !sus_rd_ready) |=> (sus_rd_valid && $stable(
      sus_rd_request
  )))
  else $error("%m: suspect read dropped or changed before it was taken");

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {hdr_valid, beat_valid, syn_rd_valid, sus_rd_valid, slot_done_valid, fail_valid, idle}
  ))
  else $error("%m: unknown control output");

  a_beat_known :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid |-> !$isunknown(
      {beat_data, beat_keep, beat_first, beat_last}
  ))
  else $error("%m: unknown bits on a valid beat");

  // READS
  a_syn_read_slot :
  assert property (@(posedge clk) disable iff (!rst_n) syn_rd_valid |->
      (slot_job_valid[syn_rd_slot] && !slot_abandon[syn_rd_slot]))
  else $error("%m: syndrome read of slot %0d without a live job", syn_rd_slot);

  a_sus_counts :
  assert property (@(posedge clk) disable iff (!rst_n) (sus_outstanding <= 3'd4) &&
      (sus_stale <= sus_outstanding))
  else $error("%m: %0d suspect reads outstanding, %0d stale", sus_outstanding, sus_stale);

  // SLOTS AND BUFFERS
  // The pulse leaves a flop in the cycle after the job was closed
  logic [3:0] job_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) job_valid_q <= 4'd0;
    else job_valid_q <= slot_job_valid;
  end

  a_done_live :
  assert property (@(posedge clk) disable iff (!rst_n || clear) slot_done_valid |->
      (job_valid_q[slot_done_slot] && !slot_job_valid[slot_done_slot]))
  else $error("%m: slot done for slot %0d without a job", slot_done_slot);

  a_free_busy :
  assert property (@(posedge clk) disable iff (!rst_n) buf_free_valid |->
      buf_busy[2*buf_free_slot+buf_free_buf])
  else $error("%m: rebuild buffer %0d of slot %0d freed while free", buf_free_buf, buf_free_slot);

  // RELEASE
  // Nothing rebuilt is released without a passing CRC-32: the checker runs its own CRC over
  // the released beats and compares it, at the last beat, with the packet's trailer.
  logic [31:0] crc_state;
  logic [31:0] crc_next;
  logic [15:0] byte_count;
  logic [15:0] byte_next;

  hfh_crc32_64 u_crc (
      .crc_in (beat_first ? 32'hFFFF_FFFF : crc_state),
      .data   (beat_data),
      .keep   (beat_keep),
      .crc_out(crc_next)
  );

  assign byte_next = (beat_first ? 16'd0 : byte_count) + 16'($countones(beat_keep));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_state  <= 32'hFFFF_FFFF;
      byte_count <= 16'd0;
    end else if (beat_valid && beat_ready) begin
      crc_state  <= crc_next;
      byte_count <= byte_next;
    end
  end

  a_release_crc :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      (beat_valid && beat_ready && beat_last) |-> ((~crc_next == rel_crc) && (byte_next == rel_len)))
  else
    $error(
        "%m: released packet has CRC-32 %08x and %0d bytes, its trailer says %08x and %0d",
        ~crc_next,
        byte_next,
        rel_crc,
        rel_len
    );

  a_release_state :
  assert property (@(posedge clk) disable iff (!rst_n) (hdr_valid || beat_valid) |->
      (rel_sending && !idle))
  else $error("%m: header or beat offered outside a checked release");

  a_quiesce_start :
  assert property (@(posedge clk) disable iff (!rst_n || clear) (quiesce && !rel_sending) |=>
      !rel_sending)
  else $error("%m: release started under quiesce");

endmodule

bind hfh_fix hfh_fix_chk u_hfh_fix_chk (
    .clk(clk),
    .rst_n(rst_n),
    .clear(clear),
    .quiesce(quiesce),
    .hdr_valid(fix_hdr_valid),
    .hdr_ready(fix_hdr_ready),
    .hdr_fields({
      fix_hdr_kind,
      fix_hdr_channel,
      fix_hdr_session,
      fix_hdr_seq,
      fix_hdr_count,
      fix_hdr_plen,
      fix_hdr_time
    }),
    .beat_valid(fix_beat_valid),
    .beat_ready(fix_beat_ready),
    .beat_data(fix_beat_data),
    .beat_keep(fix_beat_keep),
    .beat_first(fix_beat_first),
    .beat_last(fix_beat_last),
    .rel_len(u_rel.r_len),
    .rel_crc(u_rel.r_crc),
    .rel_sending(u_rel.state == 2'd3),
    .syn_rd_valid(fix_syn_rd_valid),
    .syn_rd_slot(fix_syn_rd_slot),
    .sus_rd_valid(sus_rd_valid),
    .sus_rd_ready(sus_rd_ready),
    .sus_rd_request({sus_rd_row, sus_rd_word}),
    .sus_outstanding(u_sched.u_ahead.outstanding),
    .sus_stale(u_sched.u_ahead.stale),
    .slot_job_valid(u_sched.slot_job_valid),
    .slot_abandon(u_sched.slot_abandon),
    .slot_done_valid(fix_slot_done_valid),
    .slot_done_slot(fix_slot_done_slot),
    .buf_free_valid(u_sched.buf_free_valid),
    .buf_free_slot(u_sched.buf_free_slot),
    .buf_free_buf(u_sched.buf_free_buf),
    .buf_busy({u_sched.buf_busy[3], u_sched.buf_busy[2], u_sched.buf_busy[1], u_sched.buf_busy[0]}),
    .fail_valid(fec_fail_valid),
    .idle(fix_idle)
);
