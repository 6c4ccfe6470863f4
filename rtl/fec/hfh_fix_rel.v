// Length and CRC-32 check, header fields and release of rebuilt packets.

module hfh_fix_rel (
    clk,
    rst_n,
    clear,
    quiesce,
    csr_chan_prof,
    csr_prof,
    csr_time,
    syn_job_valid,
    syn_job_slot,
    syn_job_data,
    kes_fix_fail_valid,
    kes_fix_fail_slot,
    kes_fix_fail_column,
    kes_fix_done_valid,
    kes_fix_done_slot,
    slot_abandon,
    slot_slow,
    slot_channel,
    miss_valid,
    miss_channel,
    syn_fail_valid,
    syn_fail_channel,
    rec_valid,
    rec_data,
    rec_pop,
    buf_re,
    buf_raddr,
    buf_rdata,
    buf_free_valid,
    buf_free_slot,
    buf_free_buf,
    fix_hdr_valid,
    fix_hdr_ready,
    fix_hdr_kind,
    fix_hdr_channel,
    fix_hdr_session,
    fix_hdr_seq,
    fix_hdr_count,
    fix_hdr_plen,
    fix_hdr_time,
    fix_beat_valid,
    fix_beat_ready,
    fix_beat_data,
    fix_beat_keep,
    fix_beat_first,
    fix_beat_last,
    fec_fail_valid,
    fec_fail_channel,
    fix_event,
    fix_idle
);

  `include "hfh_defs.vh"
  `include "hfh_fec_defs.vh"

  localparam SLOTS = HFH_SLOTS;
  localparam POSITIONS = HFH_FEC_POSITIONS;
  localparam POS_W = HFH_FEC_POS_W;
  localparam WORD_W = HFH_SYN_WORD_IDX_W;
  localparam CRC_W = 32;
  localparam BUF_W = CRC_W + HFH_DATA_W;
  localparam BUF_ADDR_W = HFH_SLOT_W + 1 + WORD_W;
  localparam REC_W = HFH_FEC_REC_W;
  localparam COL_W = HFH_FEC_COL_W;
  localparam WINDOW_WORDS = HFH_FIELD_LIMIT / 8;
  localparam WINDOW_W = HFH_FIELD_LIMIT * 8;
  localparam LEN_W = 16;
  localparam READS = WINDOW_WORDS + 1;  // length word, then the window
  localparam READ_W = 4;
  localparam BEAT_DEPTH = 4;
  localparam BEAT_CNT_W = 3;
  localparam EV_W = HFH_FX_EV_N * HFH_EV_CNT_W;

  // States
  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_READ = 2'd1;
  localparam [1:0] ST_CHECK = 2'd2;
  localparam [1:0] ST_SEND = 2'd3;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire quiesce;

  input wire [HFH_CHANNELS*HFH_PROF_IDX_W-1:0] csr_chan_prof;
  input wire [HFH_PROFILES*HFH_PROF_W-1:0] csr_prof;
  input wire [HFH_TS_W-1:0] csr_time;

  input wire syn_job_valid;
  input wire [HFH_SLOT_W-1:0] syn_job_slot;
  input wire [HFH_FEC_JOB_W-1:0] syn_job_data;
  input wire kes_fix_fail_valid;
  input wire [HFH_SLOT_W-1:0] kes_fix_fail_slot;
  input wire [COL_W-1:0] kes_fix_fail_column;
  input wire kes_fix_done_valid;
  input wire [HFH_SLOT_W-1:0] kes_fix_done_slot;

  input wire [SLOTS-1:0] slot_abandon;
  input wire [SLOTS-1:0] slot_slow;
  input wire [SLOTS*HFH_CH_W-1:0] slot_channel;
  input wire miss_valid;
  input wire [HFH_CH_W-1:0] miss_channel;
  input wire syn_fail_valid;
  input wire [HFH_CH_W-1:0] syn_fail_channel;

  input wire rec_valid;
  input wire [REC_W-1:0] rec_data;
  output wire rec_pop;

  output wire buf_re;
  output wire [BUF_ADDR_W-1:0] buf_raddr;
  input wire [BUF_W-1:0] buf_rdata;
  output reg buf_free_valid;
  output reg [HFH_SLOT_W-1:0] buf_free_slot;
  output reg buf_free_buf;

  output wire fix_hdr_valid;
  input wire fix_hdr_ready;
  output reg [HFH_KIND_W-1:0] fix_hdr_kind;
  output reg [HFH_CH_W-1:0] fix_hdr_channel;
  output reg [HFH_SESS_W-1:0] fix_hdr_session;
  output reg [HFH_SEQ_W-1:0] fix_hdr_seq;
  output reg [HFH_CNT_W-1:0] fix_hdr_count;
  output reg [HFH_PLEN_W-1:0] fix_hdr_plen;
  output reg [HFH_TS_W-1:0] fix_hdr_time;

  output wire fix_beat_valid;
  input wire fix_beat_ready;
  output wire [HFH_DATA_W-1:0] fix_beat_data;
  output wire [HFH_KEEP_W-1:0] fix_beat_keep;
  output wire fix_beat_first;
  output wire fix_beat_last;

  output reg fec_fail_valid;
  output reg [HFH_CH_W-1:0] fec_fail_channel;
  output reg [EV_W-1:0] fix_event;
  output wire fix_idle;

  reg [1:0] state;

  // FAILED COLUMNS PER SLOT
  // Only the lowest failed payload column and any failed trailer column matter, because a
  // packet fails when a failed column lies below its length or in the trailer.
  reg [COL_W-1:0] fail_low[0:SLOTS-1];
  reg [SLOTS-1:0] fail_trailer;
  integer s;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fail_trailer <= {SLOTS{1'b0}};
      for (s = 0; s < SLOTS; s = s + 1) fail_low[s] <= {COL_W{1'b1}};
    end else if (clear) begin
      fail_trailer <= {SLOTS{1'b0}};
      for (s = 0; s < SLOTS; s = s + 1) fail_low[s] <= {COL_W{1'b1}};
    end else begin
      for (s = 0; s < SLOTS; s = s + 1) begin
        if (syn_job_valid && (syn_job_slot == s[HFH_SLOT_W-1:0])) begin
          fail_low[s] <= {COL_W{1'b1}};
          fail_trailer[s] <= 1'b0;
        end else if (kes_fix_fail_valid && (kes_fix_fail_slot == s[HFH_SLOT_W-1:0])) begin
          if (kes_fix_fail_column >= HFH_COL_PAD_LEN[COL_W-1:0]) begin
            fail_trailer[s] <= 1'b1;
          end else if (kes_fix_fail_column < fail_low[s]) begin
            fail_low[s] <= kes_fix_fail_column;
          end
        end
      end
    end
  end

  // SUSPECTS LEFT UNCHECKED
  // With n - k - e = 0 the slow path passes every column as received, and a suspect's
  // trailer was computed by its receiver from the same bytes, so nothing has checked a
  // suspect of such a block. Its packet fails like one with a failed column.
  reg [POSITIONS-1:0] sus_unchecked[0:SLOTS-1];
  wire [6:0] job_erased;
  wire [6:0] job_parity;
  wire job_unchecked;

  hfh_fix_count u_erased (
      .count_mask(syn_job_data[HFH_JOB_ERASE+:POSITIONS]),
      .count_ones(job_erased)
  );

  assign job_parity = syn_job_data[HFH_JOB_N+:7] - syn_job_data[HFH_JOB_K+:7];
  assign job_unchecked = syn_job_data[HFH_JOB_SLOW] && (job_parity == job_erased);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (s = 0; s < SLOTS; s = s + 1) sus_unchecked[s] <= {POSITIONS{1'b0}};
    end else if (clear) begin
      for (s = 0; s < SLOTS; s = s + 1) sus_unchecked[s] <= {POSITIONS{1'b0}};
    end else begin
      for (s = 0; s < SLOTS; s = s + 1) begin
        if (syn_job_valid && (syn_job_slot == s[HFH_SLOT_W-1:0])) begin
          sus_unchecked[s] <= job_unchecked ? syn_job_data[HFH_JOB_SUSPECT+:POSITIONS]
                                            : {POSITIONS{1'b0}};
        end
      end
    end
  end

  // PACKET RECORD
  reg [HFH_SLOT_W-1:0] r_slot;
  reg r_buf;
  reg [LEN_W-1:0] r_len;
  reg [CRC_W-1:0] r_crc;
  reg [HFH_CH_W-1:0] r_channel;
  reg [HFH_PROF_W-1:0] r_prof;
  reg r_len_ok;
  reg r_decode_ok;
  wire [HFH_SLOT_W-1:0] rec_slot;
  wire [POS_W-1:0] rec_pos;
  wire [LEN_W-1:0] rec_len;
  wire [HFH_CH_W-1:0] rec_channel;
  wire rec_len_ok;
  wire take;
  wire drop;

  assign rec_slot = rec_data[HFH_REC_SLOT+:HFH_SLOT_W];
  assign rec_pos = rec_data[HFH_REC_POS+:POS_W];
  assign rec_len = rec_data[HFH_REC_LEN+:LEN_W];
  assign rec_channel = slot_channel[rec_slot*HFH_CH_W+:HFH_CH_W];
  assign rec_len_ok = (rec_len != {LEN_W{1'b0}}) &&
      (rec_len <= HFH_MAX_PAYLOAD[LEN_W-1:0]) &&
      !(rec_data[HFH_REC_NZ_ANY] && ({5'd0, rec_data[HFH_REC_NZ_LAST+:COL_W]} >= rec_len));

  // A record of an abandoned slot is dropped without a report.
  assign drop = (state == ST_IDLE) && rec_valid && slot_abandon[rec_slot];
  assign take = (state == ST_IDLE) && rec_valid && !slot_abandon[rec_slot] && !quiesce;

  always @(posedge clk) begin
    if (take) begin
      r_slot <= rec_slot;
      r_buf <= rec_data[HFH_REC_BUF];
      r_len <= rec_len;
      r_crc <= rec_data[HFH_REC_CRC+:CRC_W];
      r_channel <= rec_channel;
      r_len_ok <= rec_len_ok;
      r_decode_ok <= !sus_unchecked[rec_slot][rec_pos] && (!slot_slow[rec_slot] ||
          (!fail_trailer[rec_slot] && ({5'd0, fail_low[rec_slot]} >= rec_len)));
    end
  end

  // CHECK READS
  // Read the word that holds byte L (with the CRC-32 state before it), then the eight
  // words of the field window, which are also the first eight beats.
  reg [READ_W-1:0] read_index;
  reg tag_valid;
  reg [READ_W-1:0] tag_index;
  reg rd_valid;
  reg [READ_W-1:0] rd_index;
  reg [BUF_W-1:0] rd_data;
  reg [HFH_DATA_W-1:0] window[0:WINDOW_WORDS-1];
  reg window_done;
  reg crc_done;
  reg crc_ok;
  reg fields_done;
  wire [WORD_W-1:0] len_word;
  wire check_read;
  wire [CRC_W-1:0] crc_final;
  wire [HFH_KEEP_W-1:0] len_keep;

  assign len_word   = r_len_ok ? r_len[WORD_W+2:3] : HFH_FEC_TRAILER_WORD[WORD_W-1:0];
  assign check_read = (state == ST_READ) && !quiesce;
  assign len_keep   = ~({HFH_KEEP_W{1'b1}} << r_len[2:0]);

  hfh_crc32_64 u_crc (
      .crc_in (rd_data[HFH_DATA_W+:CRC_W]),
      .data   (rd_data[0+:HFH_DATA_W]),
      .keep   (len_keep),
      .crc_out(crc_final)
  );

  // PROFILE
  // The profile is looked up over the first two read cycles, one table per cycle, because
  // the fields are needed only once the window is in.
  reg [HFH_PROF_IDX_W-1:0] r_prof_index;

  always @(posedge clk) begin
    if ((state == ST_READ) && (read_index == {READ_W{1'b0}})) begin
      r_prof_index <= csr_chan_prof[r_channel*HFH_PROF_IDX_W+:HFH_PROF_IDX_W];
    end
    if ((state == ST_READ) && (read_index == {{(READ_W - 1) {1'b0}}, 1'b1})) begin
      r_prof <= csr_prof[r_prof_index*HFH_PROF_W+:HFH_PROF_W];
    end
  end

  // BEAT READ-AHEAD
  reg [WORD_W-1:0] ahead_word;
  reg ahead_tag;
  reg [WORD_W-1:0] beat_index;
  reg hdr_taken;
  wire [WORD_W-1:0] beat_count;
  wire ahead_read;
  wire beat_full;
  wire beat_empty;
  wire [BEAT_CNT_W-1:0] beat_queued;
  wire [HFH_DATA_W-1:0] beat_head;
  wire beat_from_window;
  wire beat_take;
  wire beat_pop;
  wire beat_done;
  wire send_done;

  assign beat_count = r_len[WORD_W+2:3] + {{(WORD_W - 1) {1'b0}}, r_len[2:0] != 3'd0};
  assign ahead_read = (state == ST_SEND) && (ahead_word < beat_count) &&
      ({1'b0, beat_queued} + {3'd0, ahead_tag} < BEAT_DEPTH);
  assign beat_from_window = beat_index < WINDOW_WORDS[WORD_W-1:0];
  assign beat_done = beat_index == beat_count;
  assign fix_beat_valid = (state == ST_SEND) && !beat_done && (beat_from_window || !beat_empty);
  assign fix_beat_data = beat_from_window ? window[beat_index[2:0]] : beat_head;
  assign fix_beat_first = beat_index == {WORD_W{1'b0}};
  assign fix_beat_last = beat_index == beat_count - 1'b1;
  assign fix_beat_keep = (fix_beat_last && (r_len[2:0] != 3'd0)) ? len_keep : {HFH_KEEP_W{1'b1}};
  assign beat_take = fix_beat_valid && fix_beat_ready;
  assign beat_pop = beat_take && !beat_from_window;
  assign fix_hdr_valid = (state == ST_SEND) && !hdr_taken;
  assign send_done = (hdr_taken || fix_hdr_ready) && (beat_done || (beat_take && fix_beat_last));

  assign buf_re = check_read || ahead_read;
  assign buf_raddr = {
    r_slot,
    r_buf,
    check_read ? ((read_index == 0) ? len_word : {{(WORD_W - READ_W) {1'b0}}, read_index - 1'b1}) :
        ahead_word
  };

  hfh_fifo #(
      .WIDTH(HFH_DATA_W),
      .DEPTH(BEAT_DEPTH)
  ) u_beats (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear || (state != ST_SEND)),
      .push     (ahead_tag),
      .push_data(buf_rdata[0+:HFH_DATA_W]),
      .full     (beat_full),
      .pop      (beat_pop),
      .pop_data (beat_head),
      .empty    (beat_empty),
      .count    (beat_queued)
  );

  // FIELDS
  wire [  WINDOW_W-1:0] window_bytes;
  wire [HFH_SESS_W-1:0] fld_session;
  wire [ HFH_SEQ_W-1:0] fld_seq;
  wire [ HFH_CNT_W-1:0] fld_count;

  genvar w;
  generate
    for (w = 0; w < WINDOW_WORDS; w = w + 1) begin : g_window
      assign window_bytes[w*HFH_DATA_W+:HFH_DATA_W] = window[w];
    end
  endgenerate

  hfh_rx_fields #(
      .BYTES(HFH_FIELD_LIMIT)
  ) u_fields (
      .fld_bytes  (window_bytes),
      .fld_prof   (r_prof),
      .fld_session(fld_session),
      .fld_seq    (fld_seq),
      .fld_count  (fld_count)
  );

  // CONTROL
  wire check_pass;
  wire check_fail;

  assign check_pass = (state == ST_CHECK) && fields_done && crc_done &&
      r_len_ok && crc_ok && r_decode_ok && !quiesce;
  assign check_fail = (state == ST_CHECK) && fields_done && crc_done &&
      !(r_len_ok && crc_ok && r_decode_ok);
  assign rec_pop = drop || check_pass || check_fail;
  assign fix_idle = state != ST_SEND;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      read_index <= {READ_W{1'b0}};
      tag_valid <= 1'b0;
      tag_index <= {READ_W{1'b0}};
      rd_valid <= 1'b0;
      rd_index <= {READ_W{1'b0}};
      window_done <= 1'b0;
      crc_done <= 1'b0;
      crc_ok <= 1'b0;
      fields_done <= 1'b0;
      ahead_word <= {WORD_W{1'b0}};
      ahead_tag <= 1'b0;
      beat_index <= {WORD_W{1'b0}};
      hdr_taken <= 1'b0;
      buf_free_valid <= 1'b0;
      buf_free_slot <= {HFH_SLOT_W{1'b0}};
      buf_free_buf <= 1'b0;
    end else if (clear) begin
      state <= ST_IDLE;
      read_index <= {READ_W{1'b0}};
      tag_valid <= 1'b0;
      tag_index <= {READ_W{1'b0}};
      rd_valid <= 1'b0;
      rd_index <= {READ_W{1'b0}};
      window_done <= 1'b0;
      crc_done <= 1'b0;
      crc_ok <= 1'b0;
      fields_done <= 1'b0;
      ahead_word <= {WORD_W{1'b0}};
      ahead_tag <= 1'b0;
      beat_index <= {WORD_W{1'b0}};
      hdr_taken <= 1'b0;
      buf_free_valid <= 1'b0;
      buf_free_slot <= {HFH_SLOT_W{1'b0}};
      buf_free_buf <= 1'b0;
    end else begin
      // Read tags follow the RAM and then the register behind it
      tag_valid <= check_read;
      tag_index <= read_index;
      rd_valid  <= tag_valid;
      rd_index  <= tag_index;
      ahead_tag <= ahead_read;

      if (rd_valid && (rd_index == READS[READ_W-1:0] - 1'b1)) window_done <= 1'b1;
      fields_done <= window_done;
      if (rd_valid && (rd_index == {READ_W{1'b0}})) begin
        crc_done <= 1'b1;
        crc_ok   <= ~crc_final == r_crc;
      end

      buf_free_valid <= drop || check_fail || ((state == ST_SEND) && send_done);
      buf_free_slot  <= drop ? rec_slot : r_slot;
      buf_free_buf   <= drop ? rec_data[HFH_REC_BUF] : r_buf;

      case (state)
        ST_IDLE: begin
          read_index <= {READ_W{1'b0}};
          window_done <= 1'b0;
          crc_done <= 1'b0;
          fields_done <= 1'b0;
          if (take) state <= ST_READ;
        end
        ST_READ: begin
          if (quiesce) begin
            state <= ST_IDLE;
          end else begin
            read_index <= read_index + 1'b1;
            if (read_index == READS[READ_W-1:0] - 1'b1) state <= ST_CHECK;
          end
        end
        ST_CHECK: begin
          ahead_word <= WINDOW_WORDS[WORD_W-1:0];
          beat_index <= {WORD_W{1'b0}};
          hdr_taken  <= 1'b0;
          if (check_pass) state <= ST_SEND;
          else if (check_fail || quiesce) state <= ST_IDLE;
        end
        default: begin
          if (ahead_read) ahead_word <= ahead_word + 1'b1;
          if (beat_take) beat_index <= beat_index + 1'b1;
          if (fix_hdr_valid && fix_hdr_ready) hdr_taken <= 1'b1;
          if (send_done) state <= ST_IDLE;
        end
      endcase
    end
  end

  // Read data is registered before any use
  always @(posedge clk) begin
    if (tag_valid) begin
      rd_data <= buf_rdata;
    end
    if (rd_valid && (rd_index != {READ_W{1'b0}})) begin
      window[rd_index[2:0]-3'd1] <= rd_data[0+:HFH_DATA_W];
    end
  end

  // HEADER
  // The profile marks end of session by its count value, then a zero count is a heartbeat.
  always @(posedge clk) begin
    if (window_done && !fields_done) begin
      fix_hdr_channel <= r_channel;
      fix_hdr_session <= fld_session;
      fix_hdr_seq <= fld_seq;
      fix_hdr_count <= fld_count;
      fix_hdr_plen <= r_len[HFH_PLEN_W-1:0];
      if (r_len < {8'd0, r_prof[HFH_PF_MSG_OFF+:HFH_MOFF_W]}) fix_hdr_kind <= HFH_KIND_DROP;
      else if (r_prof[HFH_PF_EOS_EN] && (fld_count == r_prof[HFH_PF_EOS_VAL+:HFH_CNT_W]))
        fix_hdr_kind <= HFH_KIND_EOS;
      else if (fld_count == {HFH_CNT_W{1'b0}}) fix_hdr_kind <= HFH_KIND_HEARTBEAT;
      else fix_hdr_kind <= HFH_KIND_DATA;
    end
    if (check_pass) fix_hdr_time <= csr_time;
  end

  // FAILURES AND EVENTS
  // A slow-path block with a failed column counts once, when its decode is done
  wire decode_block_fail;

  assign decode_block_fail = kes_fix_done_valid &&
      (fail_trailer[kes_fix_done_slot] || (fail_low[kes_fix_done_slot] != {COL_W{1'b1}}));

  // Reports from the check, from missing weights and from hfh_syn may meet, so they are
  // kept as one pending bit per channel and sent lowest channel first. A second report of
  // a channel still pending merges with the first, which hfh_gap treats alike.
  reg [HFH_CHANNELS-1:0] fail_pend;
  reg [HFH_CHANNELS-1:0] fail_new;
  reg [HFH_CHANNELS-1:0] fail_all;
  reg [HFH_CHANNELS-1:0] fail_below;
  reg [HFH_CHANNELS-1:0] fail_first;
  reg fail_any;
  reg [HFH_CH_W-1:0] fail_channel;
  integer c;

  always @* begin
    fail_new = {HFH_CHANNELS{1'b0}};
    if (check_fail) fail_new[r_channel] = 1'b1;
    if (miss_valid) fail_new[miss_channel] = 1'b1;
    if (syn_fail_valid) fail_new[syn_fail_channel] = 1'b1;
    fail_all   = fail_pend | fail_new;

    // Lowest pending channel: one-hot first by a prefix OR in log2 levels, then an OR encoder
    fail_below = {fail_all[HFH_CHANNELS-2:0], 1'b0};
    for (c = 1; c < HFH_CHANNELS; c = c * 2) fail_below = fail_below | (fail_below << c);
    fail_first = fail_all & ~fail_below;
    fail_any = |fail_all;
    fail_channel = {HFH_CH_W{1'b0}};
    for (c = 0; c < HFH_CHANNELS; c = c + 1) begin
      if (fail_first[c]) fail_channel = fail_channel | c[HFH_CH_W-1:0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fail_pend <= {HFH_CHANNELS{1'b0}};
      fec_fail_valid <= 1'b0;
      fec_fail_channel <= {HFH_CH_W{1'b0}};
      fix_event <= {EV_W{1'b0}};
    end else if (clear) begin
      fail_pend <= {HFH_CHANNELS{1'b0}};
      fec_fail_valid <= 1'b0;
      fec_fail_channel <= {HFH_CH_W{1'b0}};
      fix_event <= {EV_W{1'b0}};
    end else begin
      fail_pend <= fail_all & ~fail_first;
      fec_fail_valid <= fail_any;
      fec_fail_channel <= fail_channel;
      fix_event <= {EV_W{1'b0}};
      fix_event[HFH_FX_EV_REBUILT*HFH_EV_CNT_W+:HFH_EV_CNT_W] <= {
        2'b00, fix_hdr_valid && fix_hdr_ready
      };
      fix_event[HFH_FX_EV_CRC_FAIL*HFH_EV_CNT_W+:HFH_EV_CNT_W] <=
          {1'b0, check_fail} + {1'b0, miss_valid};
      fix_event[HFH_FX_EV_DECODE_FAIL*HFH_EV_CNT_W+:HFH_EV_CNT_W] <=
          {1'b0, decode_block_fail} + {1'b0, syn_fail_valid};
    end
  end

  wire unused_rel = beat_full;

endmodule
