// Ethernet, IPv4 and UDP header capture, early checks and the payload window of one line.

module hfh_rx_parse #(
    parameter RADIO = 0
) (
    clk,
    rst_n,
    clear,
    valid_s1,
    data_s1,
    index_s1,
    valid_s2,
    keep_s2,
    index_s2,
    lk_found,
    key_valid,
    key_addr,
    key_port,
    par_payload,
    par_udp_len,
    par_need,
    par_reason,
    par_checked,
    par_head,
    par_venue_next
);

  `include "hfh_defs.vh"

  localparam INDEX_W = 11;
  localparam VENUE_START = (RADIO != 0) ? HFH_FEC_HDR_BYTES : 0;
  localparam WIN_BYTES = VENUE_START + HFH_FIELD_LIMIT;
  localparam HEAD_BYTES = (RADIO != 0) ? HFH_FEC_HDR_BYTES : 10;
  localparam POS_W = 7;  // frame byte positions inside the headers, up to 86
  localparam [15:0] UDP_MIN = 16'd8;
  localparam [15:0] UDP_MIN_R = 16'd8 + HFH_FEC_HDR_BYTES;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire valid_s1;  // parsed beat in stage 1
  input wire [HFH_DATA_W-1:0] data_s1;
  input wire [INDEX_W-1:0] index_s1;
  input wire valid_s2;  // same beat one cycle later
  input wire [HFH_KEEP_W-1:0] keep_s2;
  input wire [INDEX_W-1:0] index_s2;
  input wire lk_found;
  output wire key_valid;
  output wire [31:0] key_addr;
  output wire [15:0] key_port;
  output wire [POS_W-1:0] par_payload;  // frame position of UDP payload byte 0
  output wire [15:0] par_udp_len;
  output wire [16:0] par_need;  // frame length that completes the UDP payload
  output wire [HFH_RX_EV_N-1:0] par_reason;  // first early check failing at this beat
  output wire par_checked;  // last early check decided at this beat
  output wire [HEAD_BYTES*8-1:0] par_head;  // first payload bytes, registered
  output wire [HFH_FIELD_LIMIT*8-1:0] par_venue_next;  // venue bytes with stage 1 written

  wire [7:0] lane[0:7];

  genvar g;
  generate
    for (g = 0; g < 8; g = g + 1) begin : g_lane
      assign lane[g] = data_s1[g*8+:8];
    end
  endgenerate

  // GEOMETRY
  reg              vlan_q;
  reg  [     15:0] etype_q;
  reg  [      7:0] vihl_q;
  reg  [     15:0] ip_len_q;
  reg  [     13:0] frag_q;
  reg  [      7:0] proto_q;
  reg  [     15:0] addr_hi_q;
  reg  [     15:0] addr_lo_q;
  reg  [     15:0] udp_len_q;
  reg  [     20:0] csum_q;

  wire [      3:0] ihl;
  wire [POS_W-1:0] ip_start;
  reg  [POS_W-1:0] ip_end;
  reg  [POS_W-1:0] payload;
  wire [POS_W-1:0] ip_last;
  wire             poff_hi;
  wire [      3:0] payload_beat;
  wire [      3:0] port_beat;
  wire [      2:0] len_lane;
  wire             tpid_here;

  // The geometry is registered from the captured IHL. It is first needed at beat 4,
  // two cycles after the IHL byte of a tagged frame is captured.
  assign ihl      = vihl_q[3:0];
  assign ip_start = vlan_q ? 7'd18 : 7'd14;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ip_end  <= 7'd0;
      payload <= 7'd0;
    end else begin
      ip_end  <= ip_start + {1'b0, ihl, 2'b00};
      payload <= ip_start + {1'b0, ihl, 2'b00} + 7'd8;
    end
  end

  assign ip_last      = ip_end - 7'd1;
  assign poff_hi      = payload[2];  // payload starts at lane 2 or lane 6
  assign payload_beat = payload[6:3];
  assign port_beat    = poff_hi ? payload_beat : payload_beat - 4'd1;
  assign len_lane     = poff_hi ? 3'd3 : 3'd7;
  assign tpid_here    = {lane[4], lane[5]} == HFH_ETYPE_VLAN;

  // HEADER CAPTURE
  // Fields sit at fixed lanes once the tag is known. Beat 1 decides the tag and
  // beat 4 or later holds the UDP header, so the stage 1 geometry is ready in time.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vlan_q    <= 1'b0;
      etype_q   <= 16'd0;
      vihl_q    <= 8'd0;
      ip_len_q  <= 16'd0;
      frag_q    <= 14'd0;
      proto_q   <= 8'd0;
      addr_hi_q <= 16'd0;
      addr_lo_q <= 16'd0;
      udp_len_q <= 16'd0;
    end else if (clear) begin
      vlan_q    <= 1'b0;
      etype_q   <= 16'd0;
      vihl_q    <= 8'd0;
      ip_len_q  <= 16'd0;
      frag_q    <= 14'd0;
      proto_q   <= 8'd0;
      addr_hi_q <= 16'd0;
      addr_lo_q <= 16'd0;
      udp_len_q <= 16'd0;
    end else if (valid_s1) begin
      if (index_s1 == 11'd1) begin
        etype_q <= {lane[4], lane[5]};
        vlan_q  <= tpid_here;
        if (!tpid_here) vihl_q <= lane[6];
      end
      if (index_s1 == 11'd2) begin
        if (vlan_q) begin
          etype_q  <= {lane[0], lane[1]};
          vihl_q   <= lane[2];
          ip_len_q <= {lane[4], lane[5]};
        end else begin
          ip_len_q <= {lane[0], lane[1]};
          frag_q   <= {lane[4][5:0], lane[5]};
          proto_q  <= lane[7];
        end
      end
      if (index_s1 == 11'd3) begin
        if (vlan_q) begin
          frag_q  <= {lane[0][5:0], lane[1]};
          proto_q <= lane[3];
        end else begin
          addr_hi_q <= {lane[6], lane[7]};
        end
      end
      if (index_s1 == 11'd4) begin
        if (vlan_q) begin
          addr_hi_q <= {lane[2], lane[3]};
          addr_lo_q <= {lane[4], lane[5]};
        end else begin
          addr_lo_q <= {lane[0], lane[1]};
        end
      end
      if ((index_s1 >= 11'd4) && (index_s1 == {7'd0, port_beat})) begin
        udp_len_q <= poff_hi ? {lane[2], lane[3]} : {lane[6], lane[7]};
      end
    end
  end

  // LOOKUP KEY
  // Without a tag and with a 20-byte IP header the address ends in the port beat.
  wire addr_in_beat;

  assign addr_in_beat = !vlan_q && (index_s1 == 11'd4);
  assign key_valid    = valid_s1 && (index_s1 >= 11'd4) && (index_s1 == {7'd0, port_beat});
  assign key_addr     = {addr_hi_q, addr_in_beat ? {lane[0], lane[1]} : addr_lo_q};
  assign key_port     = poff_hi ? {lane[0], lane[1]} : {lane[4], lane[5]};

  // IP HEADER CHECKSUM
  // Words before beat 4 lie in any valid header, so only the start is masked there.
  reg     [ 3:0] word_in;
  wire    [15:0] word        [0:3];
  wire    [16:0] pair_sum_lo;
  wire    [16:0] pair_sum_hi;
  wire    [17:0] word_sum;
  integer        k;

  always @* begin
    for (k = 0; k < 4; k = k + 1) begin
      if (index_s1 == 11'd0) word_in[k] = 1'b0;
      else if (index_s1 == 11'd1) word_in[k] = (k == 3) && !tpid_here;
      else if (index_s1 == 11'd2) word_in[k] = !vlan_q || (k != 0);
      else if (index_s1 == 11'd3) word_in[k] = 1'b1;
      else if (index_s1 < {7'd0, ip_end[6:3]}) word_in[k] = 1'b1;
      else word_in[k] = (index_s1 == {7'd0, ip_end[6:3]}) && (k < ip_end[2:1]);
    end
  end

  generate
    for (g = 0; g < 4; g = g + 1) begin : g_word
      assign word[g] = word_in[g] ? {lane[2*g], lane[2*g+1]} : 16'd0;
    end
  endgenerate

  assign pair_sum_lo = {1'b0, word[0]} + {1'b0, word[1]};
  assign pair_sum_hi = {1'b0, word[2]} + {1'b0, word[3]};
  assign word_sum    = {1'b0, pair_sum_lo} + {1'b0, pair_sum_hi};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csum_q <= 21'd0;
    end else if (clear) begin
      csum_q <= 21'd0;
    end else if (valid_s1) begin
      if (index_s1 == 11'd0) csum_q <= 21'd0;
      else csum_q <= csum_q + {3'd0, word_sum};
    end
  end

  // A good header folds to 0xFFFF in one step: any carry out of the fold leaves at
  // most 0x1F, so a second fold is not needed to tell good from bad.
  wire [16:0] csum_fold;
  wire        csum_bad;

  assign csum_fold = {1'b0, csum_q[15:0]} + {12'd0, csum_q[20:16]};
  assign csum_bad  = csum_fold != 17'h0FFFF;

  // EARLY CHECKS
  // Each check is decided at the beat holding its last byte, in stage 2.
  localparam [15:0] MAX_FRAME = (RADIO != 0) ? HFH_MAX_FRAME_R : HFH_MAX_FRAME;
  localparam [15:0] IP_MAX = MAX_FRAME - 16'd14;  // largest total length without a tag
  localparam [15:0] IP_MAX_VLAN = MAX_FRAME - 16'd18;

  wire        c1_here;
  wire        c2_here;
  wire        c3_here;
  wire        c4_here;
  wire        c1_fail;
  wire        c2_fail;
  wire        udp_short;
  wire [16:0] udp_room;
  wire        udp_long;
  wire        fec_short;
  reg         ip_long_q;

  // Total length against the largest frame, registered from the beat 2 capture. The
  // IP header ends at beat 4 at the earliest, two cycles later.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ip_long_q <= 1'b0;
    end else begin
      ip_long_q <= ip_len_q > (vlan_q ? IP_MAX_VLAN : IP_MAX);
    end
  end

  assign c1_here = valid_s2 && (vlan_q ? (index_s2 == 11'd2) && keep_s2[1] :
                                         (index_s2 == 11'd1) && keep_s2[5]);
  assign c2_here = valid_s2 && (vlan_q ? (index_s2 == 11'd2) && keep_s2[2] :
                                         (index_s2 == 11'd1) && keep_s2[6]);
  assign c3_here = valid_s2 && (index_s2 >= 11'd4) && (index_s2 == {7'd0, ip_last[6:3]}) &&
                   keep_s2[ip_last[2:0]];
  assign c4_here = valid_s2 && (index_s2 >= 11'd4) && (index_s2 == {7'd0, port_beat}) &&
                   keep_s2[len_lane];

  assign c1_fail = etype_q != HFH_ETYPE_IPV4;
  assign c2_fail = (vihl_q[7:4] != 4'd4) || (ihl < 4'd5);
  assign udp_room = {1'b0, ip_len_q} - {11'd0, ihl, 2'b00};
  assign udp_short = udp_len_q < UDP_MIN;
  assign udp_long = udp_room[16] || ({1'b0, udp_len_q} > udp_room);
  assign fec_short = (RADIO != 0) && (udp_len_q < UDP_MIN_R);

  reg [HFH_RX_EV_N-1:0] reason;

  always @* begin
    reason = {HFH_RX_EV_N{1'b0}};
    if (c1_here && c1_fail) reason[HFH_RX_EV_NOT_UDP] = 1'b1;
    else if (c2_here && c2_fail) reason[HFH_RX_EV_NOT_UDP] = 1'b1;
    else if (c3_here && csum_bad) reason[HFH_RX_EV_IP_CSUM] = 1'b1;
    else if (c3_here && (frag_q[13] || (frag_q[12:0] != 13'd0))) reason[HFH_RX_EV_FRAGMENT] = 1'b1;
    else if (c3_here && (proto_q != HFH_IP_PROTO_UDP)) reason[HFH_RX_EV_NOT_UDP] = 1'b1;
    else if (c3_here && ip_long_q) reason[HFH_RX_EV_OVERSIZE] = 1'b1;
    else if (c4_here && (udp_short || udp_long)) reason[HFH_RX_EV_MALFORMED] = 1'b1;
    else if (c4_here && !lk_found) reason[HFH_RX_EV_NO_CHANNEL] = 1'b1;
    else if (c4_here && fec_short) reason[HFH_RX_EV_FEC_HDR] = 1'b1;
  end

  assign par_reason  = reason;
  assign par_checked = c4_here;
  assign par_payload = payload;
  assign par_udp_len = udp_len_q;
  assign par_need    = {10'd0, ip_end} + {1'b0, udp_len_q};

  // PAYLOAD WINDOW
  // Byte j is UDP payload byte j, written from the beat and lane that carry it.
  wire [INDEX_W-1:0] window_beat;
  reg [WIN_BYTES*8-1:0] window_q;
  wire [WIN_BYTES*8-1:0] window_next;

  assign window_beat = index_s1 - {7'd0, payload_beat};

  genvar j;
  generate
    for (j = 0; j < WIN_BYTES; j = j + 1) begin : g_window
      localparam [INDEX_W-1:0] BEAT_LO = (j + 2) / 8;
      localparam [INDEX_W-1:0] BEAT_HI = (j + 6) / 8;
      localparam LANE_LO = (j + 2) % 8;
      localparam LANE_HI = (j + 6) % 8;

      wire write = valid_s1 && (window_beat == (poff_hi ? BEAT_HI : BEAT_LO));

      assign window_next[j*8+:8] = write ? (poff_hi ? lane[LANE_HI] : lane[LANE_LO]) :
                                           window_q[j*8+:8];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          window_q[j*8+:8] <= 8'd0;
        end else begin
          window_q[j*8+:8] <= window_next[j*8+:8];
        end
      end
    end
  endgenerate

  assign par_head       = window_q[0+:HEAD_BYTES*8];
  assign par_venue_next = window_next[VENUE_START*8+:HFH_FIELD_LIMIT*8];

endmodule
