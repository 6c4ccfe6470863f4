// Request frames to the recovery servers, with rate limit and reply matching.

module hfh_req (
    clk,
    rst_n,
    clear,
    quiesce,
    gap_req_valid,
    gap_req_ready,
    gap_req_channel,
    gap_req_slot,
    gap_req_first,
    gap_req_count,
    gap_req_retry,
    rng_valid,
    rng_kind,
    rng_channel,
    rng_slot,
    chan_rst_valid,
    chan_rst_channel,
    chan_clear_valid,
    chan_clear_channel,
    sess_rd_channel,
    sess_rd_session,
    rec_hdr_valid,
    rec_hdr_kind,
    rec_hdr_channel,
    rec_dec_valid,
    rec_dec_action,
    req_chan_open,
    m_req_tdata,
    m_req_tkeep,
    m_req_tlast,
    m_req_tvalid,
    m_req_tready,
    req_idle,
    req_event,
    csr_chan_prof,
    csr_req_src_mac,
    csr_req_dst_mac,
    csr_req_src_addr,
    csr_req_src_port,
    csr_req_server_addr,
    csr_req_server_port,
    csr_req_rate,
    csr_req_retry
);

  `include "hfh_defs.vh"
  `include "hfh_regs.vh"

  localparam BEAT_W = 3;
  localparam [BEAT_W-1:0] LAST_BEAT = 3'd7;  // 62-byte frame in 8 beats
  localparam [BEAT_W-1:0] TAKE_BEAT = 3'd6;  // beat from which the next request is taken
  localparam [HFH_KEEP_W-1:0] LAST_KEEP = 8'h3F;
  localparam [1:0] BUILD_CYCLES = 2'd1;  // fields copied, checksum tree runs behind the beats
  localparam INDEX_W = HFH_CH_W + HFH_SEG_W;
  localparam RANGES = HFH_CHANNELS * HFH_SEGMENTS;
  localparam TIME_W = 27;  // frame start times modulo 2^27
  localparam [HFH_REQ_RATE_W-1:0] RATE_LEAD = 16'd3;  // accept to first beat, plus one
  localparam [HFH_REQ_RATE_W-1:0] RATE_OPEN = 16'd2;

  // Fixed header fields
  localparam [15:0] IP_VERSION_TOS = 16'h4500;
  localparam [15:0] IP_TOTAL_LEN = 16'd48;  // 20 + 8 + 20
  localparam [15:0] IP_IDENT = 16'h0000;
  localparam [15:0] IP_FLAGS = 16'h4000;  // don't fragment
  localparam [15:0] IP_TTL_PROTO = 16'h4011;  // TTL 64, UDP
  localparam [15:0] UDP_LEN = 16'd28;
  localparam [18:0] IP_FIXED_SUM = {3'd0, IP_VERSION_TOS} + {3'd0, IP_TOTAL_LEN} + {3'd0, IP_IDENT} +
      {3'd0, IP_FLAGS} + {3'd0, IP_TTL_PROTO};

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire quiesce;

  input wire gap_req_valid;
  output wire gap_req_ready;
  input wire [HFH_CH_W-1:0] gap_req_channel;
  input wire [HFH_SEG_W-1:0] gap_req_slot;
  input wire [HFH_SEQ_W-1:0] gap_req_first;
  input wire [HFH_CNT_W-1:0] gap_req_count;
  input wire gap_req_retry;

  input wire rng_valid;
  input wire [HFH_RNG_W-1:0] rng_kind;
  input wire [HFH_CH_W-1:0] rng_channel;
  input wire [HFH_SEG_W-1:0] rng_slot;
  input wire chan_rst_valid;
  input wire [HFH_CH_W-1:0] chan_rst_channel;
  input wire chan_clear_valid;
  input wire [HFH_CH_W-1:0] chan_clear_channel;

  output wire [HFH_CH_W-1:0] sess_rd_channel;
  input wire [HFH_SESS_W-1:0] sess_rd_session;

  input wire rec_hdr_valid;
  input wire [HFH_KIND_W-1:0] rec_hdr_kind;
  input wire [HFH_CH_W-1:0] rec_hdr_channel;
  input wire rec_dec_valid;
  input wire [HFH_ACT_W-1:0] rec_dec_action;
  output wire [HFH_CHANNELS-1:0] req_chan_open;

  output reg [HFH_DATA_W-1:0] m_req_tdata;
  output wire [HFH_KEEP_W-1:0] m_req_tkeep;
  output wire m_req_tlast;
  output wire m_req_tvalid;
  input wire m_req_tready;

  output wire req_idle;
  output wire [HFH_FX_EV_N*HFH_EV_CNT_W-1:0] req_event;

  input wire [HFH_CHANNELS*HFH_PROF_IDX_W-1:0] csr_chan_prof;
  input wire [HFH_MAC_W-1:0] csr_req_src_mac;
  input wire [HFH_MAC_W-1:0] csr_req_dst_mac;
  input wire [HFH_IP_ADDR_W-1:0] csr_req_src_addr;
  input wire [HFH_UDP_PORT_W-1:0] csr_req_src_port;
  input wire [HFH_PROFILES*HFH_IP_ADDR_W-1:0] csr_req_server_addr;
  input wire [HFH_PROFILES*HFH_UDP_PORT_W-1:0] csr_req_server_port;
  input wire [HFH_REQ_RATE_W-1:0] csr_req_rate;
  input wire [HFH_REQ_RETRY_W-1:0] csr_req_retry;

  // TAKEN REQUEST
  // One request is held from its transfer until its frame starts. The frame on the
  // port has its own beat counter, so the next request is taken while the last
  // beats of the previous frame leave, and frames follow back to back.
  localparam [1:0] FR_IDLE = 2'd0;
  localparam [1:0] FR_BUILD = 2'd1;
  localparam [1:0] FR_WAIT = 2'd2;  // built, held by the port, rate, retry or quiesce

  reg [1:0] frame_state_q;
  reg [1:0] build_count_q;
  reg sending_q;
  reg [BEAT_W-1:0] beat_q;  // beat on the port
  reg [HFH_REQ_RATE_W-1:0] rate_wait_q;
  // A frame starts one cycle after its start is decided, so the rate looks one cycle ahead.
  wire rate_open = (rate_wait_q <= RATE_OPEN);
  wire accept = gap_req_valid & gap_req_ready;
  wire beat_done = m_req_tvalid & m_req_tready;
  wire first_beat_done = beat_done && (beat_q == {BEAT_W{1'b0}});
  wire last_beat_done = beat_done && (beat_q == LAST_BEAT);
  wire port_free = !sending_q || last_beat_done;
  wire retry_open;
  wire built;
  wire frame_start;

  // A request is taken only when its frame can start 2 cycles later, so the retry
  // timer of hfh_gap, which starts at the transfer, also starts at the frame.
  assign gap_req_ready = (frame_state_q == FR_IDLE) && (!sending_q || (beat_q >= TAKE_BEAT)) &&
      (rate_wait_q <= RATE_LEAD) && !quiesce && !clear;

  // ACCEPTED REQUEST
  // Settings are copied at the transfer, so a register write never changes a frame
  // that is waiting or being sent.
  wire [HFH_PROF_IDX_W-1:0] accept_profile =
      csr_chan_prof[gap_req_channel*HFH_PROF_IDX_W+:HFH_PROF_IDX_W];
  reg [HFH_CH_W-1:0] channel_q;
  reg [HFH_SEQ_W-1:0] first_q;
  reg [HFH_CNT_W-1:0] count_q;
  reg retry_q;
  reg [INDEX_W-1:0] index_q;
  reg [HFH_MAC_W-1:0] dst_mac_q;
  reg [HFH_MAC_W-1:0] src_mac_q;
  reg [HFH_IP_ADDR_W-1:0] src_addr_q;
  reg [HFH_IP_ADDR_W-1:0] dst_addr_q;
  reg [HFH_UDP_PORT_W-1:0] src_port_q;
  reg [HFH_UDP_PORT_W-1:0] dst_port_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      channel_q  <= {HFH_CH_W{1'b0}};
      first_q    <= {HFH_SEQ_W{1'b0}};
      count_q    <= {HFH_CNT_W{1'b0}};
      retry_q    <= 1'b0;
      index_q    <= {INDEX_W{1'b0}};
      dst_mac_q  <= {HFH_MAC_W{1'b0}};
      src_mac_q  <= {HFH_MAC_W{1'b0}};
      src_addr_q <= {HFH_IP_ADDR_W{1'b0}};
      dst_addr_q <= {HFH_IP_ADDR_W{1'b0}};
      src_port_q <= {HFH_UDP_PORT_W{1'b0}};
      dst_port_q <= {HFH_UDP_PORT_W{1'b0}};
    end else if (accept) begin
      channel_q  <= gap_req_channel;
      first_q    <= gap_req_first;
      count_q    <= gap_req_count;
      retry_q    <= gap_req_retry;
      index_q    <= {gap_req_channel, gap_req_slot};
      dst_mac_q  <= csr_req_dst_mac;
      src_mac_q  <= csr_req_src_mac;
      src_addr_q <= csr_req_src_addr;
      dst_addr_q <= csr_req_server_addr[accept_profile*HFH_IP_ADDR_W+:HFH_IP_ADDR_W];
      src_port_q <= csr_req_src_port;
      dst_port_q <= csr_req_server_port[accept_profile*HFH_UDP_PORT_W+:HFH_UDP_PORT_W];
    end
  end

  // SESSION
  // The arbiter answers one cycle after the channel, so the session is in place three
  // cycles after the transfer, well before beat 5.
  reg [HFH_SESS_W-1:0] session_q;
  reg [1:0] session_wait_q;

  assign sess_rd_channel = channel_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      session_wait_q <= 2'b00;
      session_q      <= {HFH_SESS_W{1'b0}};
    end else begin
      session_wait_q <= {session_wait_q[0], accept};
      if (session_wait_q[1]) begin
        session_q <= sess_rd_session;
      end
    end
  end

  // IPV4 HEADER CHECKSUM
  // Three adder stages: address halves, their sum with the fixed fields, and the
  // carry fold. The second fold cannot carry again. The checksum is ready four
  // cycles after the transfer, when beat 3 is loaded at the earliest.
  reg  [16:0] src_sum_q;
  reg  [16:0] dst_sum_q;
  reg  [18:0] total_sum_q;
  reg  [16:0] fold_sum_q;
  wire [15:0] ip_checksum = ~(fold_sum_q[15:0] +{15'd0, fold_sum_q[16]});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      src_sum_q   <= 17'd0;
      dst_sum_q   <= 17'd0;
      total_sum_q <= 19'd0;
      fold_sum_q  <= 17'd0;
    end else begin
      src_sum_q   <= {1'b0, src_addr_q[31:16]} + {1'b0, src_addr_q[15:0]};
      dst_sum_q   <= {1'b0, dst_addr_q[31:16]} + {1'b0, dst_addr_q[15:0]};
      total_sum_q <= {2'b00, src_sum_q} + {2'b00, dst_sum_q} + IP_FIXED_SUM;
      fold_sum_q  <= {1'b0, total_sum_q[15:0]} + {14'd0, total_sum_q[18:16]};
    end
  end

  // RETRY SPACING
  // A retry also waits until REQ_RETRY has passed since the first beat of the
  // range's previous frame, which covers a previous first beat held back by
  // m_req_tready. The deadline is ready in the cycle after the build.
  reg  [TIME_W-1:0] now_q;
  reg  [TIME_W-1:0] retry_due_q;
  wire [TIME_W-1:0] last_start;
  wire [TIME_W-1:0] retry_distance = now_q - retry_due_q;
  wire              build_start = (frame_state_q == FR_BUILD) && (build_count_q == 2'd0);

  assign retry_open = !retry_q || !retry_distance[TIME_W-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q       <= {TIME_W{1'b0}};
      retry_due_q <= {TIME_W{1'b0}};
    end else begin
      now_q <= now_q + 1'b1;
      if (build_start) begin
        retry_due_q <= last_start + {{TIME_W - HFH_REQ_RETRY_W{1'b0}}, csr_req_retry};
      end
    end
  end

  hfh_ram_1r1w #(
      .WIDTH(TIME_W),
      .DEPTH(RANGES)
  ) u_last_start (
      .clk  (clk),
      .we   (first_beat_done),
      .waddr(index_q),
      .wdata(now_q),
      .re   (accept),
      .raddr({gap_req_channel, gap_req_slot}),
      .rdata(last_start)
  );

  // FRAME SEQUENCE
  // A first request may start at the end of its build. A retry waits one cycle more
  // for its spacing check.
  assign built = ((frame_state_q == FR_BUILD) && (build_count_q == BUILD_CYCLES - 1) && !retry_q) ||
      ((frame_state_q == FR_WAIT) && retry_open);
  assign frame_start = built && port_free && rate_open && !quiesce && !clear;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_state_q <= FR_IDLE;
      build_count_q <= 2'd0;
    end else if (clear) begin
      frame_state_q <= FR_IDLE;
      build_count_q <= 2'd0;
    end else begin
      case (frame_state_q)
        FR_IDLE: begin
          if (accept) begin
            frame_state_q <= FR_BUILD;
            build_count_q <= 2'd0;
          end
        end
        FR_BUILD: begin
          build_count_q <= build_count_q + 2'd1;
          if (build_count_q == BUILD_CYCLES - 1) begin
            frame_state_q <= frame_start ? FR_IDLE : FR_WAIT;
          end
        end
        FR_WAIT: begin
          if (frame_start) begin
            frame_state_q <= FR_IDLE;
          end
        end
        default: frame_state_q <= FR_IDLE;
      endcase
    end
  end

  // PORT
  // The beat on the port is a register. Beat 7 comes from its own copy of the
  // request's tail, because the next request overwrites the fields during beat 6.
  reg [HFH_SEQ_W/2+HFH_CNT_W-1:0] tail_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sending_q <= 1'b0;
      beat_q    <= {BEAT_W{1'b0}};
      tail_q    <= {HFH_SEQ_W / 2 + HFH_CNT_W{1'b0}};
    end else if (clear) begin
      sending_q <= 1'b0;
      beat_q    <= {BEAT_W{1'b0}};
    end else begin
      if (frame_start) begin
        sending_q <= 1'b1;
        beat_q    <= {BEAT_W{1'b0}};
        tail_q    <= {first_q[HFH_SEQ_W/2-1:0], count_q};
      end else if (last_beat_done) begin
        sending_q <= 1'b0;
        beat_q    <= {BEAT_W{1'b0}};
      end else if (beat_done) begin
        beat_q <= beat_q + 1'b1;
      end
    end
  end

  // RATE LIMIT
  // Loaded at the first beat of a frame, so frame starts are REQ_RATE cycles apart.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rate_wait_q <= {HFH_REQ_RATE_W{1'b0}};
    end else if (first_beat_done) begin
      rate_wait_q <= csr_req_rate;
    end else if (rate_wait_q != {HFH_REQ_RATE_W{1'b0}}) begin
      rate_wait_q <= rate_wait_q - 1'b1;
    end
  end

  // BEATS
  // Byte 0 of a beat is bits 7:0 and is first on the wire.
  function [HFH_DATA_W-1:0] beat_bytes;
    input [7:0] b0;
    input [7:0] b1;
    input [7:0] b2;
    input [7:0] b3;
    input [7:0] b4;
    input [7:0] b5;
    input [7:0] b6;
    input [7:0] b7;
    begin
      beat_bytes = {b7, b6, b5, b4, b3, b2, b1, b0};
    end
  endfunction

  wire [BEAT_W-1:0] next_beat = frame_start ? {BEAT_W{1'b0}} : beat_q + 1'b1;
  wire load_beat = frame_start || (beat_done && !last_beat_done);
  reg [HFH_DATA_W-1:0] beat_data;

  always @* begin
    case (next_beat)
      3'd0:
      beat_data = beat_bytes(
        dst_mac_q[47:40],
        dst_mac_q[39:32],
        dst_mac_q[31:24],
        dst_mac_q[23:16],
        dst_mac_q[15:8],
        dst_mac_q[7:0],
        src_mac_q[47:40],
        src_mac_q[39:32]
      );
      3'd1:
      beat_data = beat_bytes(
        src_mac_q[31:24],
        src_mac_q[23:16],
        src_mac_q[15:8],
        src_mac_q[7:0],
        HFH_ETYPE_IPV4[15:8],
        HFH_ETYPE_IPV4[7:0],
        IP_VERSION_TOS[15:8],
        IP_VERSION_TOS[7:0]
      );
      3'd2:
      beat_data = beat_bytes(
        IP_TOTAL_LEN[15:8],
        IP_TOTAL_LEN[7:0],
        IP_IDENT[15:8],
        IP_IDENT[7:0],
        IP_FLAGS[15:8],
        IP_FLAGS[7:0],
        IP_TTL_PROTO[15:8],
        IP_TTL_PROTO[7:0]
      );
      3'd3:
      beat_data = beat_bytes(
        ip_checksum[15:8],
        ip_checksum[7:0],
        src_addr_q[31:24],
        src_addr_q[23:16],
        src_addr_q[15:8],
        src_addr_q[7:0],
        dst_addr_q[31:24],
        dst_addr_q[23:16]
      );
      3'd4:
      beat_data = beat_bytes(
        dst_addr_q[15:8],
        dst_addr_q[7:0],
        src_port_q[15:8],
        src_port_q[7:0],
        dst_port_q[15:8],
        dst_port_q[7:0],
        UDP_LEN[15:8],
        UDP_LEN[7:0]
      );
      3'd5:
      beat_data = beat_bytes(
        8'h00,
        8'h00,
        session_q[7:0],
        session_q[15:8],
        session_q[23:16],
        session_q[31:24],
        session_q[39:32],
        session_q[47:40]
      );
      3'd6:
      beat_data = beat_bytes(
        session_q[55:48],
        session_q[63:56],
        session_q[71:64],
        session_q[79:72],
        first_q[63:56],
        first_q[55:48],
        first_q[47:40],
        first_q[39:32]
      );
      default:
      beat_data = beat_bytes(
        tail_q[47:40],
        tail_q[39:32],
        tail_q[31:24],
        tail_q[23:16],
        tail_q[15:8],
        tail_q[7:0],
        8'h00,
        8'h00
      );
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_req_tdata <= {HFH_DATA_W{1'b0}};
    end else if (load_beat) begin
      m_req_tdata <= beat_data;
    end
  end

  assign m_req_tvalid = sending_q;
  assign m_req_tlast  = (beat_q == LAST_BEAT);
  assign m_req_tkeep  = m_req_tlast ? LAST_KEEP : {HFH_KEEP_W{1'b1}};
  assign req_idle     = !sending_q;

  // OUTSTANDING REQUESTS
  wire reply_valid;
  wire reply_late;

  hfh_req_table u_table (
      .clk               (clk),
      .rst_n             (rst_n),
      .clear             (clear),
      .accept_valid      (accept),
      .accept_index      ({gap_req_channel, gap_req_slot}),
      .rng_valid         (rng_valid),
      .rng_kind          (rng_kind),
      .rng_channel       (rng_channel),
      .rng_slot          (rng_slot),
      .chan_rst_valid    (chan_rst_valid),
      .chan_rst_channel  (chan_rst_channel),
      .chan_clear_valid  (chan_clear_valid),
      .chan_clear_channel(chan_clear_channel),
      .rec_hdr_valid     (rec_hdr_valid),
      .rec_hdr_kind      (rec_hdr_kind),
      .rec_hdr_channel   (rec_hdr_channel),
      .rec_dec_valid     (rec_dec_valid),
      .rec_dec_action    (rec_dec_action),
      .csr_req_retry     (csr_req_retry),
      .req_chan_open     (req_chan_open),
      .reply_valid       (reply_valid),
      .reply_late        (reply_late)
  );

  // COUNTER EVENTS
  reg request_q;
  reg retry_event_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_q     <= 1'b0;
      retry_event_q <= 1'b0;
    end else begin
      request_q     <= first_beat_done & ~clear;
      retry_event_q <= first_beat_done & retry_q & ~clear;
    end
  end

  reg [HFH_FX_EV_N*HFH_EV_CNT_W-1:0] events;

  always @* begin
    events                                      = {HFH_FX_EV_N * HFH_EV_CNT_W{1'b0}};
    events[HFH_FX_EV_REQUESTS*HFH_EV_CNT_W]     = request_q;
    events[HFH_FX_EV_RETRIES*HFH_EV_CNT_W]      = retry_event_q;
    events[HFH_FX_EV_REPLIES*HFH_EV_CNT_W]      = reply_valid;
    events[HFH_FX_EV_REPLIES_LATE*HFH_EV_CNT_W] = reply_late;
  end

  assign req_event = events;

endmodule
