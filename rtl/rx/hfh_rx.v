// Receiver of one input line: header parse, channel lookup, venue fields and frame checks.

module hfh_rx #(
    /* verilator lint_off UNUSEDPARAM */
    parameter LINE  = 0,  // names the instance in the bound checker
    /* verilator lint_on UNUSEDPARAM */
    parameter RADIO = 0
) (
    clk,
    rst_n,
    clear,
    quiesce,
    enable,
    s_tdata,
    s_tkeep,
    s_tlast,
    s_tuser,
    s_tvalid,
    s_tready,
    tbl_addr,
    tbl_port,
    tbl_valid,
    chan_prof,
    prof,
    time_now,
    rx_beat_valid,
    rx_beat_data,
    rx_beat_keep,
    rx_beat_first,
    rx_beat_last,
    rx_hdr_valid,
    rx_hdr_kind,
    rx_hdr_channel,
    rx_hdr_session,
    rx_hdr_seq,
    rx_hdr_count,
    rx_hdr_plen,
    rx_hdr_poff,
    rx_hdr_time,
    rx_hdr_tag,
    rx_hdr_fec,
    rx_fc_valid,
    rx_fc_bad,
    rx_fc_tag,
    rx_event,
    rx_settled
);

  `include "hfh_defs.vh"

  // Header record and frame check leave this many cycles after the input handshake
  // of their beat, and every beat is passed with the same delay.

  localparam INDEX_W = 11;
  localparam [INDEX_W-1:0] INDEX_MAX = {INDEX_W{1'b1}};
  localparam HEAD_BYTES = (RADIO != 0) ? HFH_FEC_HDR_BYTES : 10;
  localparam VENUE_START = (RADIO != 0) ? HFH_FEC_HDR_BYTES : 0;
  localparam [14:0] MAX_FRAME = (RADIO != 0) ? HFH_MAX_FRAME_R : HFH_MAX_FRAME;
  localparam FEC_W = 32;
  localparam ADDR_W = 32;
  localparam PORT_W = 16;
  localparam DPOS_W = 9;
  localparam SHORT_BYTES = 10;  // venue bytes that can end a header within a beat of the port

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire quiesce;
  input wire enable;

  input wire [HFH_DATA_W-1:0] s_tdata;
  input wire [HFH_KEEP_W-1:0] s_tkeep;
  input wire s_tlast;
  input wire s_tuser;
  input wire s_tvalid;
  output wire s_tready;

  input wire [HFH_CHANNELS*ADDR_W-1:0] tbl_addr;
  input wire [HFH_CHANNELS*PORT_W-1:0] tbl_port;
  input wire [HFH_CHANNELS-1:0] tbl_valid;
  input wire [HFH_CHANNELS*HFH_PROF_IDX_W-1:0] chan_prof;
  input wire [HFH_PROFILES*HFH_PROF_W-1:0] prof;
  input wire [HFH_TS_W-1:0] time_now;

  output reg rx_beat_valid;
  output reg [HFH_DATA_W-1:0] rx_beat_data;
  output reg [HFH_KEEP_W-1:0] rx_beat_keep;
  output reg rx_beat_first;
  output reg rx_beat_last;

  output reg rx_hdr_valid;
  output reg [HFH_KIND_W-1:0] rx_hdr_kind;
  output reg [HFH_CH_W-1:0] rx_hdr_channel;
  output reg [HFH_SESS_W-1:0] rx_hdr_session;
  output reg [HFH_SEQ_W-1:0] rx_hdr_seq;
  output reg [HFH_CNT_W-1:0] rx_hdr_count;
  output reg [HFH_PLEN_W-1:0] rx_hdr_plen;
  output reg [HFH_POFF_W-1:0] rx_hdr_poff;
  output reg [HFH_TS_W-1:0] rx_hdr_time;
  output reg [HFH_TAG_W-1:0] rx_hdr_tag;
  output reg [FEC_W-1:0] rx_hdr_fec;

  output reg rx_fc_valid;
  output reg rx_fc_bad;
  output reg [HFH_TAG_W-1:0] rx_fc_tag;

  output reg [HFH_RX_EV_N-1:0] rx_event;
  output wire rx_settled;

  // INPUT HANDSHAKE
  // The ready is a register, so the reset net never reaches the handshake or the
  // beat enables. It rises in the second cycle after the reset ends.
  reg ready_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  assign s_tready = ready_q && !clear;

  wire in_fire;

  assign in_fire = s_tvalid && s_tready;

  // FRAMING
  // The frame tracker follows the MAC, so clear leaves it alone: after a clear that
  // cut a frame, the rest of that frame arrives and must not be taken as a new frame.
  reg                in_frame_q;
  reg  [INDEX_W-1:0] in_index_q;
  wire               in_sof;
  wire [INDEX_W-1:0] in_index;

  assign in_sof   = !in_frame_q;
  assign in_index = in_frame_q ? in_index_q : {INDEX_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_frame_q <= 1'b0;
      in_index_q <= {INDEX_W{1'b0}};
    end else if (in_fire) begin
      in_frame_q <= !s_tlast;
      in_index_q <= (in_index == INDEX_MAX) ? INDEX_MAX : in_index + 1'b1;
    end
  end

  // DATAPATH RESET
  // While quiesce is high, settled rises once the frame in progress at its start has ended
  // and that frame's check has left the output registers. Frames that start later are not
  // waited for.
  localparam SETTLE_STAGES = 3;

  reg                     between_q;
  reg [SETTLE_STAGES-1:0] settled_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      between_q <= 1'b0;
      settled_q <= {SETTLE_STAGES{1'b0}};
    end else if (!quiesce) begin
      between_q <= 1'b0;
      settled_q <= {SETTLE_STAGES{1'b0}};
    end else begin
      between_q <= between_q || !in_frame_q || (in_fire && s_tlast);
      settled_q <= {settled_q[SETTLE_STAGES-2:0], between_q};
    end
  end

  assign rx_settled = settled_q[SETTLE_STAGES-1];

  // A frame is live from its first beat until clear; beats of a cut frame are dropped.
  reg  in_live_q;
  reg  in_disabled_q;
  wire in_live;
  wire in_disabled;

  assign in_live     = in_sof || in_live_q;
  assign in_disabled = in_sof ? !enable : in_disabled_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_live_q     <= 1'b0;
      in_disabled_q <= 1'b0;
    end else if (clear) begin
      in_live_q     <= 1'b0;
      in_disabled_q <= 1'b0;
    end else if (in_fire) begin
      in_live_q     <= in_live && !s_tlast;
      in_disabled_q <= in_disabled;
    end
  end

  // STAGE 1: INPUT REGISTER
  reg                  valid_s1;
  reg [HFH_DATA_W-1:0] data_s1;
  reg [HFH_KEEP_W-1:0] keep_s1;
  reg                  last_s1;
  reg                  user_s1;
  reg                  sof_s1;
  reg                  disabled_s1;
  reg [   INDEX_W-1:0] index_s1;
  reg [  HFH_TS_W-1:0] time_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else if (clear) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= in_fire && in_live;
    end
  end

  always @(posedge clk) begin
    if (in_fire) begin
      data_s1     <= s_tdata;
      keep_s1     <= s_tkeep;
      last_s1     <= s_tlast;
      user_s1     <= s_tuser;
      sof_s1      <= in_sof;
      disabled_s1 <= in_disabled;
      index_s1    <= in_index;
      time_s1     <= time_now;
    end
  end

  reg [HFH_TS_W-1:0] frame_time_q;

  always @(posedge clk) begin
    if (valid_s1 && sof_s1) frame_time_q <= time_s1;
  end

  // STAGE 2 REGISTERS
  reg                  valid_s2;
  reg [HFH_DATA_W-1:0] data_s2;
  reg [HFH_KEEP_W-1:0] keep_s2;
  reg                  last_s2;
  reg                  user_s2;
  reg                  sof_s2;
  reg                  disabled_s2;
  reg [   INDEX_W-1:0] index_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else if (clear) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
    end
  end

  always @(posedge clk) begin
    if (valid_s1) begin
      data_s2     <= data_s1;
      keep_s2     <= keep_s1;
      last_s2     <= last_s1;
      user_s2     <= user_s1;
      sof_s2      <= sof_s1;
      disabled_s2 <= disabled_s1;
      index_s2    <= index_s1;
    end
  end

  // PARSE AND LOOKUP
  wire                         parse_s1;
  wire                         parse_s2;
  wire                         key_valid;
  wire [           ADDR_W-1:0] key_addr;
  wire [           PORT_W-1:0] key_port;
  wire [                  6:0] payload;
  wire [                 15:0] udp_len;
  wire [                 16:0] need;
  wire [      HFH_RX_EV_N-1:0] early_reason;
  wire                         early_checked;
  wire [     HEAD_BYTES*8-1:0] head;
  wire [HFH_FIELD_LIMIT*8-1:0] venue_next;
  wire                         lk_found;
  wire [         HFH_CH_W-1:0] lk_channel;
  wire [   HFH_PROF_IDX_W-1:0] lk_prof;
  wire                         lk_ready_q;
  wire [         HFH_CH_W-1:0] lk_channel_q;
  wire [   HFH_PROF_IDX_W-1:0] lk_prof_q;

  assign parse_s1 = valid_s1 && !disabled_s1;
  assign parse_s2 = valid_s2 && !disabled_s2;

  hfh_rx_parse #(
      .RADIO(RADIO)
  ) u_parse (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (clear),
      .valid_s1      (parse_s1),
      .data_s1       (data_s1),
      .index_s1      (index_s1),
      .valid_s2      (parse_s2),
      .keep_s2       (keep_s2),
      .index_s2      (index_s2),
      .lk_found      (lk_found),
      .key_valid     (key_valid),
      .key_addr      (key_addr),
      .key_port      (key_port),
      .par_payload   (payload),
      .par_udp_len   (udp_len),
      .par_need      (need),
      .par_reason    (early_reason),
      .par_checked   (early_checked),
      .par_head      (head),
      .par_venue_next(venue_next)
  );

  hfh_rx_lookup u_lookup (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .frame_start (valid_s1 && sof_s1),
      .key_valid   (key_valid),
      .key_addr    (key_addr),
      .key_port    (key_port),
      .tbl_addr    (tbl_addr),
      .tbl_port    (tbl_port),
      .tbl_valid   (tbl_valid),
      .chan_prof   (chan_prof),
      .lk_found    (lk_found),
      .lk_channel  (lk_channel),
      .lk_prof     (lk_prof),
      .lk_ready_q  (lk_ready_q),
      .lk_channel_q(lk_channel_q),
      .lk_prof_q   (lk_prof_q)
  );

  // The registered lookup result is ready three cycles after the port beat. Only a
  // header that ends in the port beat itself is decided on the encoder output, and
  // then only through selects of values prepared for every profile.
  wire [HFH_PROF_IDX_W-1:0] prof_index;
  wire [      HFH_CH_W-1:0] channel;
  wire [    HFH_PROF_W-1:0] prof_known;

  assign prof_index = lk_ready_q ? lk_prof_q : lk_prof;
  assign channel    = lk_ready_q ? lk_channel_q : lk_channel;
  assign prof_known = prof[lk_prof_q*HFH_PROF_W+:HFH_PROF_W];

  // DECISION POSITIONS
  // Frame position of the last venue header byte for every profile, from the
  // registered geometry.
  wire [                    6:0] venue;
  wire [                    3:0] venue_beat;
  reg  [HFH_PROFILES*DPOS_W-1:0] dpos_q;
  wire [       HFH_PROFILES-1:0] short_all;
  wire [             DPOS_W-1:0] decision_pos;
  wire                           payload_short;

  assign venue      = payload + VENUE_START;
  assign venue_beat = venue[6:3];

  genvar p;
  generate
    for (p = 0; p < HFH_PROFILES; p = p + 1) begin : g_prof
      wire [HFH_MOFF_W-1:0] moff = prof[p*HFH_PROF_W+HFH_PF_MSG_OFF+:HFH_MOFF_W];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) dpos_q[p*DPOS_W+:DPOS_W] <= {DPOS_W{1'b0}};
        else dpos_q[p*DPOS_W+:DPOS_W] <= {2'b00, venue} + {1'b0, moff} - 1'b1;
      end

      assign short_all[p] = {1'b0, udp_len} < ({9'd0, moff} + 17'd8 + VENUE_START);
    end
  endgenerate

  assign decision_pos  = dpos_q[prof_index*DPOS_W+:DPOS_W];
  assign payload_short = short_all[prof_index];

  // FIELDS
  // With the profile known in stage 1, the fields are taken from the window as it is
  // written and compared in stage 2. On A, B and recovery a header can end one beat
  // after the port beat (first-message offset up to 10) or in it (up to 2); those
  // fields are taken in stage 2 from venue bytes 0 to 9 and 0 to 1.
  wire [HFH_SESS_W-1:0] known_session;
  wire [ HFH_SEQ_W-1:0] known_seq;
  wire [ HFH_CNT_W-1:0] known_count;
  reg  [HFH_SESS_W-1:0] known_session_s2;
  reg  [ HFH_SEQ_W-1:0] known_seq_s2;
  reg  [ HFH_CNT_W-1:0] known_count_s2;

  hfh_rx_fields #(
      .BYTES(HFH_FIELD_LIMIT)
  ) u_fields (
      .fld_bytes  (venue_next),
      .fld_prof   (prof_known),
      .fld_session(known_session),
      .fld_seq    (known_seq),
      .fld_count  (known_count)
  );

  always @(posedge clk) begin
    if (valid_s1) begin
      known_session_s2 <= known_session;
      known_seq_s2     <= known_seq;
      known_count_s2   <= known_count;
    end
  end

  wire [HFH_SESS_W-1:0] fld_session;
  wire [ HFH_SEQ_W-1:0] fld_seq;
  wire [ HFH_CNT_W-1:0] fld_count;
  wire                  fld_heartbeat;
  wire                  fld_eos;

  generate
    if (RADIO != 0) begin : g_known
      assign fld_session = known_session_s2;
      assign fld_seq = known_seq_s2;
      assign fld_count = known_count_s2;
      assign fld_heartbeat = fld_count == {HFH_CNT_W{1'b0}};
      assign fld_eos       = prof_known[HFH_PF_EOS_EN] &&
                             (fld_count == prof_known[HFH_PF_EOS_VAL+:HFH_CNT_W]);
    end else begin : g_short
      localparam DIRECT_BYTES = 2;
      localparam FIELDS_W = HFH_SESS_W + HFH_SEQ_W + HFH_CNT_W + 2;

      reg                              known_s2;
      wire [           HFH_SESS_W-1:0] short_session;
      wire [            HFH_SEQ_W-1:0] short_seq;
      wire [            HFH_CNT_W-1:0] short_count;
      wire [            HFH_CNT_W-1:0] count_known;
      wire [HFH_PROFILES*FIELDS_W-1:0] direct_all;
      wire [             FIELDS_W-1:0] direct;

      always @(posedge clk) begin
        if (valid_s1) known_s2 <= lk_ready_q;
      end

      hfh_rx_fields #(
          .BYTES(SHORT_BYTES)
      ) u_fields_short (
          .fld_bytes  (head[0+:SHORT_BYTES*8]),
          .fld_prof   (prof_known),
          .fld_session(short_session),
          .fld_seq    (short_seq),
          .fld_count  (short_count)
      );

      // Fields and kind of every profile from venue bytes 0 and 1
      for (p = 0; p < HFH_PROFILES; p = p + 1) begin : g_direct
        wire [HFH_PROF_W-1:0] prof_p = prof[p*HFH_PROF_W+:HFH_PROF_W];
        wire [HFH_SESS_W-1:0] session_p;
        wire [ HFH_SEQ_W-1:0] seq_p;
        wire [ HFH_CNT_W-1:0] count_p;

        hfh_rx_fields #(
            .BYTES(DIRECT_BYTES)
        ) u_fields_direct (
            .fld_bytes  (head[0+:DIRECT_BYTES*8]),
            .fld_prof   (prof_p),
            .fld_session(session_p),
            .fld_seq    (seq_p),
            .fld_count  (count_p)
        );

        assign direct_all[p*FIELDS_W+:FIELDS_W] = {
          prof_p[HFH_PF_EOS_EN] && (count_p == prof_p[HFH_PF_EOS_VAL+:HFH_CNT_W]),
          count_p == {HFH_CNT_W{1'b0}},
          count_p,
          seq_p,
          session_p
        };
      end

      assign direct = direct_all[lk_prof*FIELDS_W+:FIELDS_W];
      assign count_known = known_s2 ? known_count_s2 : short_count;

      assign fld_session   = !lk_ready_q ? direct[0+:HFH_SESS_W] :
                             (known_s2 ? known_session_s2 : short_session);
      assign fld_seq       = !lk_ready_q ? direct[HFH_SESS_W+:HFH_SEQ_W] :
                             (known_s2 ? known_seq_s2 : short_seq);
      assign fld_count = !lk_ready_q ? direct[HFH_SESS_W+HFH_SEQ_W+:HFH_CNT_W] : count_known;
      assign fld_heartbeat = !lk_ready_q ? direct[FIELDS_W-2] : (count_known == {HFH_CNT_W{1'b0}});
      assign fld_eos       = !lk_ready_q ? direct[FIELDS_W-1] :
                             (prof_known[HFH_PF_EOS_EN] &&
                              (count_known == prof_known[HFH_PF_EOS_VAL+:HFH_CNT_W]));
    end
  endgenerate

  // RADIO HEADER
  wire                     fec_ok;
  wire                     fec_parity;
  wire [HFH_FEC_POS_W-1:0] fec_pos;
  wire [ HFH_FEC_KN_W-1:0] fec_k;
  wire [ HFH_FEC_KN_W-1:0] fec_n;
  wire [HFH_FEC_BLK_W-1:0] fec_block;
  wire [    HFH_SEQ_W-1:0] fec_seq;
  wire [    HFH_CNT_W-1:0] fec_count;
  wire                     fec_mismatch;

  generate
    if (RADIO != 0) begin : g_radio
      hfh_rx_fec u_fec (
          .fec_bytes (head),
          .fec_ok    (fec_ok),
          .fec_parity(fec_parity),
          .fec_pos   (fec_pos),
          .fec_k     (fec_k),
          .fec_n     (fec_n),
          .fec_block (fec_block),
          .fec_seq   (fec_seq),
          .fec_count (fec_count)
      );
      assign fec_mismatch = (fec_seq != fld_seq) || (fec_count != fld_count);
    end else begin : g_line
      assign fec_ok       = 1'b1;
      assign fec_parity   = 1'b0;
      assign fec_pos      = {HFH_FEC_POS_W{1'b0}};
      assign fec_k        = {HFH_FEC_KN_W{1'b0}};
      assign fec_n        = {HFH_FEC_KN_W{1'b0}};
      assign fec_block    = {HFH_FEC_BLK_W{1'b0}};
      assign fec_seq      = {HFH_SEQ_W{1'b0}};
      assign fec_count    = {HFH_CNT_W{1'b0}};
      assign fec_mismatch = 1'b0;
    end
  endgenerate

  // STAGE 2: PASS AND DECISION
  // The venue payload starts at UDP payload byte 0, or 16 on R. It shares the
  // payload's lane, so its first beat is the payload beat plus two on R.
  wire at_venue_beat;
  wire fec_done;
  wire fec_stop;
  wire decision_seen;

  assign at_venue_beat = index_s2 == {7'd0, venue_beat};
  assign fec_done      = (RADIO != 0) && ((index_s2 > {7'd0, venue_beat}) ||
                         (at_venue_beat && keep_s2[payload[2] ? 5 : 1]));
  assign fec_stop = fec_done && at_venue_beat && (!fec_ok || fec_parity);
  assign decision_seen = (index_s2 == {5'd0, decision_pos[8:3]}) && keep_s2[decision_pos[2:0]];

  reg  [HFH_RX_EV_N-1:0] reason_q;
  reg                    checked_q;
  reg                    pass_q;
  reg                    decided_q;
  reg  [HFH_RX_EV_N-1:0] late_q;
  reg  [  HFH_TAG_W-1:0] tag_q;
  reg  [  HFH_TAG_W-1:0] frame_tag_q;

  wire [HFH_RX_EV_N-1:0] reason_now;
  wire                   checked_now;
  wire                   pass_now;
  wire                   decide_now;

  assign reason_now = (!sof_s2 && (reason_q != 0)) ? reason_q : early_reason;
  assign checked_now = (!sof_s2 && checked_q) || early_checked;
  assign pass_now    = parse_s2 && (at_venue_beat ? (checked_now && (reason_now == 0)) :
                                                    (!sof_s2 && pass_q));
  assign decide_now = pass_now && !(!sof_s2 && decided_q) && (fec_stop || decision_seen || last_s2);

  // Header kind and the counter it raises
  reg [ HFH_KIND_W-1:0] kind;
  reg [HFH_RX_EV_N-1:0] late;

  always @* begin
    late = {HFH_RX_EV_N{1'b0}};
    kind = HFH_KIND_DROP;
    if (fec_stop) begin
      if (fec_ok) begin
        kind                   = HFH_KIND_PARITY;
        late[HFH_RX_EV_PARITY] = 1'b1;
      end else begin
        late[HFH_RX_EV_FEC_HDR] = 1'b1;
      end
    end else if ((RADIO != 0) && !fec_done) begin
      kind = HFH_KIND_DROP;
    end else if (payload_short) begin
      late[HFH_RX_EV_MALFORMED] = 1'b1;
    end else if (!decision_seen) begin
      kind = HFH_KIND_DROP;
    end else if (fec_mismatch) begin
      late[HFH_RX_EV_FEC_MISMATCH] = 1'b1;
    end else begin
      late[HFH_RX_EV_ACCEPTED] = 1'b1;
      if (fld_eos) kind = HFH_KIND_EOS;
      else if (fld_heartbeat) kind = HFH_KIND_HEARTBEAT;
      else kind = HFH_KIND_DATA;
    end
  end

  // Frame checks at the last beat
  reg     [ 3:0] keep_count;
  wire    [14:0] frame_len;
  wire           truncated;
  wire           oversize;
  integer        b;

  always @* begin
    keep_count = 4'd0;
    for (b = 0; b < HFH_KEEP_W; b = b + 1) begin
      if (keep_s2[b]) keep_count = b[3:0] + 4'd1;
    end
  end

  assign frame_len = {1'b0, index_s2, 3'd0} + {11'd0, keep_count};
  assign truncated = {2'b00, frame_len} < need;
  assign oversize  = frame_len > MAX_FRAME;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reason_q    <= {HFH_RX_EV_N{1'b0}};
      checked_q   <= 1'b0;
      pass_q      <= 1'b0;
      decided_q   <= 1'b0;
      late_q      <= {HFH_RX_EV_N{1'b0}};
      tag_q       <= {HFH_TAG_W{1'b0}};
      frame_tag_q <= {HFH_TAG_W{1'b0}};
    end else if (clear) begin
      reason_q    <= {HFH_RX_EV_N{1'b0}};
      checked_q   <= 1'b0;
      pass_q      <= 1'b0;
      decided_q   <= 1'b0;
      late_q      <= {HFH_RX_EV_N{1'b0}};
      tag_q       <= {HFH_TAG_W{1'b0}};
      frame_tag_q <= {HFH_TAG_W{1'b0}};
    end else if (valid_s2) begin
      reason_q  <= reason_now;
      checked_q <= checked_now;
      pass_q    <= pass_now;
      decided_q <= (!sof_s2 && decided_q) || decide_now;
      if (sof_s2) late_q <= {HFH_RX_EV_N{1'b0}};
      if (decide_now) begin
        late_q      <= late;
        tag_q       <= tag_q + 1'b1;
        frame_tag_q <= tag_q;
      end
    end
  end

  // Counter events, all raised with the frame's last beat
  reg [HFH_RX_EV_N-1:0] event_next;

  always @* begin
    event_next = {HFH_RX_EV_N{1'b0}};
    if (valid_s2 && last_s2) begin
      event_next[HFH_RX_EV_FRAME]   = 1'b1;
      event_next[HFH_RX_EV_FCS_BAD] = user_s2;
      if (disabled_s2) begin
        event_next[HFH_RX_EV_DISABLED] = 1'b1;
      end else begin
        if (pass_now) begin
          event_next = event_next | (decide_now ? late : late_q);
          event_next[HFH_RX_EV_TRUNCATED] = truncated;
        end else if (reason_now != 0) begin
          event_next = event_next | reason_now;
        end else begin
          event_next[HFH_RX_EV_TRUNCATED] = 1'b1;
        end
        event_next[HFH_RX_EV_OVERSIZE] = oversize || reason_now[HFH_RX_EV_OVERSIZE];
      end
    end
  end

  // STAGE 3: OUTPUT REGISTERS
  // Data outputs load every cycle and are qualified by their valid.
  wire drop_fields;
  wire parity_fields;

  assign drop_fields   = kind == HFH_KIND_DROP;
  assign parity_fields = kind == HFH_KIND_PARITY;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_beat_valid <= 1'b0;
      rx_hdr_valid  <= 1'b0;
      rx_fc_valid   <= 1'b0;
      rx_event      <= {HFH_RX_EV_N{1'b0}};
    end else if (clear) begin
      rx_beat_valid <= 1'b0;
      rx_hdr_valid  <= 1'b0;
      rx_fc_valid   <= 1'b0;
      rx_event      <= {HFH_RX_EV_N{1'b0}};
    end else begin
      rx_beat_valid <= pass_now;
      rx_hdr_valid  <= decide_now;
      rx_fc_valid   <= pass_now && last_s2;
      rx_event      <= event_next;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_beat_data   <= {HFH_DATA_W{1'b0}};
      rx_beat_keep   <= {HFH_KEEP_W{1'b0}};
      rx_beat_first  <= 1'b0;
      rx_beat_last   <= 1'b0;
      rx_fc_bad      <= 1'b0;
      rx_fc_tag      <= {HFH_TAG_W{1'b0}};
      rx_hdr_kind    <= HFH_KIND_DROP;
      rx_hdr_channel <= {HFH_CH_W{1'b0}};
      rx_hdr_session <= {HFH_SESS_W{1'b0}};
      rx_hdr_seq     <= {HFH_SEQ_W{1'b0}};
      rx_hdr_count   <= {HFH_CNT_W{1'b0}};
      rx_hdr_plen    <= {HFH_PLEN_W{1'b0}};
      rx_hdr_poff    <= {HFH_POFF_W{1'b0}};
      rx_hdr_time    <= {HFH_TS_W{1'b0}};
      rx_hdr_tag     <= {HFH_TAG_W{1'b0}};
      rx_hdr_fec     <= {FEC_W{1'b0}};
    end else begin
      rx_beat_data <= data_s2;
      rx_beat_keep <= keep_s2;
      rx_beat_first <= at_venue_beat;
      rx_beat_last <= last_s2;
      rx_fc_bad <= user_s2 || truncated || oversize;
      rx_fc_tag <= (decide_now || !decided_q) ? tag_q : frame_tag_q;
      rx_hdr_kind <= kind;
      rx_hdr_channel <= channel;
      rx_hdr_session <= (drop_fields || parity_fields) ? {HFH_SESS_W{1'b0}} : fld_session;
      rx_hdr_seq <= drop_fields ? {HFH_SEQ_W{1'b0}} : (parity_fields ? fec_seq : fld_seq);
      rx_hdr_count <= drop_fields ? {HFH_CNT_W{1'b0}} : (parity_fields ? fec_count : fld_count);
      rx_hdr_plen <= udp_len[HFH_PLEN_W-1:0] - 11'd8 - VENUE_START;
      rx_hdr_poff <= payload[HFH_POFF_W-1:0];
      rx_hdr_time <= frame_time_q;
      rx_hdr_tag <= tag_q;
      rx_hdr_fec     <= fec_done ? {fec_parity, fec_pos, fec_k, fec_n, fec_block, 3'b000} :
                                   {FEC_W{1'b0}};
    end
  end

endmodule
