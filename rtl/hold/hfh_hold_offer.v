// Hold offers: candidates to the arbiter, their grants, head pops and channel-reset frees.

module hfh_hold_offer (
    clk,
    rst_n,
    clear,
    desc_we,
    desc_handle,
    desc_first,
    desc_index,
    desc_end,
    desc_count,
    desc_plen,
    desc_poff,
    desc_moff,
    desc_lenfmt,
    desc_seqw,
    desc_time,
    desc_recovered,
    desc_report,
    link_we,
    link_addr,
    link_data,
    head_valid,
    head_handle,
    offer_want,
    rel_want,
    rel_end,
    busy,
    entry_valid,
    entry_channel,
    lock,
    withhold,
    withhold_now,
    slot_offer_valid,
    slot_offer_slot,
    slot_offer_handle,
    slot_offer_channel,
    slot_offer_first,
    slot_offer_end,
    slot_offer_count,
    slot_offer_plen,
    slot_offer_poff,
    slot_offer_moff,
    slot_offer_lenfmt,
    slot_offer_seqw,
    slot_offer_time,
    slot_offer_recovered,
    slot_offer_res,
    slot_offer_bad,
    slot_offer_start,
    slot_offer_taken,
    slot_grant_valid,
    slot_grant_slot,
    slot_grant_action,
    slot_grant_winner,
    slot_grant_lost,
    handle_failed,
    hold_cand_valid,
    hold_cand_ready,
    hold_cand_release,
    hold_cand_channel,
    hold_cand_handle,
    hold_cand_seq,
    hold_cand_count,
    hold_cand_index,
    hold_cand_good,
    hold_cand_start,
    hold_cand_recovered,
    arb_grant_valid,
    arb_grant_action,
    arb_grant_handle,
    arb_grant_seq,
    arb_grant_skip,
    arb_grant_flags,
    arb_grant_winner,
    pop_valid,
    pop_channel,
    pop_next,
    pop_end,
    pop_keep_offer,
    rel_done_valid,
    rel_done_channel,
    offer_hold_valid,
    offer_hold_channel,
    push_valid,
    push_ready,
    push_handle,
    push_channel,
    push_good,
    push_bad,
    push_first,
    push_seq,
    push_skip,
    push_count,
    push_end,
    push_plen,
    push_poff,
    push_moff,
    push_lenfmt,
    push_seqw,
    push_time,
    push_flags,
    walk_valid,
    walk_ready,
    walk_mask,
    walk_head,
    walk_tail,
    free_valid,
    free_ready,
    free_handle,
    force_valid,
    force_channel,
    shadow_lost_valid,
    shadow_lost_handle,
    shadow_lost_channel,
    shadow_lost_wait
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hfh_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Channels kept in state; smaller only for formal runs
  parameter integer CHANNELS = HFH_CHANNELS;

  localparam H_W = HFH_HANDLE_W;
  localparam K = HFH_SEGMENTS;
  localparam SRC_W = 3;

  // DESCRIPTOR FIELDS
  localparam D_FIRST = 0;
  localparam D_INDEX = D_FIRST + HFH_SEQ_W;
  localparam D_END = D_INDEX + HFH_CNT_W;
  localparam D_COUNT = D_END + HFH_SEQ_W;
  localparam D_PLEN = D_COUNT + HFH_CNT_W;
  localparam D_POFF = D_PLEN + HFH_PLEN_W;
  localparam D_MOFF = D_POFF + HFH_POFF_W;
  localparam D_LENFMT = D_MOFF + HFH_MOFF_W;
  localparam D_SEQW = D_LENFMT + 4;
  localparam D_TIME = D_SEQW + 4;
  localparam D_RECOVERED = D_TIME + HFH_TS_W;
  localparam DESC_W = D_RECOVERED + 1;

  localparam ST_W = 3;
  localparam [ST_W-1:0] ST_IDLE = 3'd0;
  localparam [ST_W-1:0] ST_READ = 3'd1;
  localparam [ST_W-1:0] ST_LOAD = 3'd2;
  localparam [ST_W-1:0] ST_CAND = 3'd3;
  localparam [ST_W-1:0] ST_WAIT = 3'd4;
  localparam [ST_W-1:0] ST_FREE = 3'd5;
  localparam [ST_W-1:0] ST_POST = 3'd6;
  localparam [ST_W-1:0] ST_NEXT = 3'd7;  // read the descriptor after a dropped head

  localparam ORIGIN_W = 2;
  localparam [ORIGIN_W-1:0] FROM_HEAD = 2'd0;
  localparam [ORIGIN_W-1:0] FROM_SLOT = 2'd1;
  localparam [ORIGIN_W-1:0] FROM_RANGE = 2'd2;

  input wire clk;
  input wire rst_n;
  input wire clear;

  // DESCRIPTOR AND LINK WRITES
  input wire desc_we;
  input wire [H_W-1:0] desc_handle;
  input wire [HFH_SEQ_W-1:0] desc_first;
  input wire [HFH_CNT_W-1:0] desc_index;
  input wire [HFH_SEQ_W-1:0] desc_end;
  input wire [HFH_CNT_W-1:0] desc_count;
  input wire [HFH_PLEN_W-1:0] desc_plen;
  input wire [HFH_POFF_W-1:0] desc_poff;
  input wire [HFH_MOFF_W-1:0] desc_moff;
  input wire [3:0] desc_lenfmt;
  input wire [3:0] desc_seqw;
  input wire [HFH_TS_W-1:0] desc_time;
  input wire desc_recovered;
  input wire desc_report;  // placed as a shadow or former shadow not reported lost
  input wire link_we;
  input wire [H_W-1:0] link_addr;
  input wire [H_W-1:0] link_data;

  // CHANNEL HEADS
  input wire [CHANNELS-1:0] head_valid;
  input wire [CHANNELS*H_W-1:0] head_handle;
  input wire [CHANNELS-1:0] offer_want;
  input wire [CHANNELS-1:0] rel_want;
  input wire [CHANNELS*HFH_SEQ_W-1:0] rel_end;
  input wire [CHANNELS-1:0] busy;
  input wire entry_valid;
  input wire [HFH_CH_W-1:0] entry_channel;
  output reg [CHANNELS-1:0] lock;
  input wire [CHANNELS-1:0] withhold;  // a former shadow of the channel waits for placement
  input wire [CHANNELS-1:0] withhold_now;

  // SOURCE REGISTER OFFERS
  input wire slot_offer_valid;
  input wire [SRC_W-1:0] slot_offer_slot;
  input wire [H_W-1:0] slot_offer_handle;
  input wire [HFH_CH_W-1:0] slot_offer_channel;
  input wire [HFH_SEQ_W-1:0] slot_offer_first;
  input wire [HFH_SEQ_W-1:0] slot_offer_end;
  input wire [HFH_CNT_W-1:0] slot_offer_count;
  input wire [HFH_PLEN_W-1:0] slot_offer_plen;
  input wire [HFH_POFF_W-1:0] slot_offer_poff;
  input wire [HFH_MOFF_W-1:0] slot_offer_moff;
  input wire [3:0] slot_offer_lenfmt;
  input wire [3:0] slot_offer_seqw;
  input wire [HFH_TS_W-1:0] slot_offer_time;
  input wire slot_offer_recovered;
  input wire slot_offer_res;
  input wire slot_offer_bad;  // its check is known and failed
  input wire slot_offer_start;  // first packet of a new session
  output wire slot_offer_taken;
  output reg slot_grant_valid;
  output reg [SRC_W-1:0] slot_grant_slot;
  output reg [HFH_ACT_W-1:0] slot_grant_action;
  output reg [H_W-1:0] slot_grant_winner;
  output reg slot_grant_lost;  // answered SHADOW after its store failure
  input wire [HFH_HANDLES-1:0] handle_failed;

  // CANDIDATE PORT
  output reg hold_cand_valid;
  input wire hold_cand_ready;
  output reg hold_cand_release;
  output reg [HFH_CH_W-1:0] hold_cand_channel;
  output reg [H_W-1:0] hold_cand_handle;
  output reg [HFH_SEQ_W-1:0] hold_cand_seq;
  output reg [HFH_CNT_W-1:0] hold_cand_count;
  output reg [HFH_CNT_W-1:0] hold_cand_index;
  output reg hold_cand_good;
  output reg hold_cand_start;
  output reg hold_cand_recovered;
  input wire arb_grant_valid;
  input wire [HFH_ACT_W-1:0] arb_grant_action;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [H_W-1:0] arb_grant_handle;  // read by the bound checker
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [HFH_SEQ_W-1:0] arb_grant_seq;
  input wire [HFH_SKIP_W-1:0] arb_grant_skip;
  input wire [2:0] arb_grant_flags;
  input wire [H_W-1:0] arb_grant_winner;

  // SEGMENT UPDATES
  output reg pop_valid;
  output reg [HFH_CH_W-1:0] pop_channel;
  output reg [H_W-1:0] pop_next;
  output reg [HFH_SEQ_W-1:0] pop_end;
  output reg pop_keep_offer;
  output reg rel_done_valid;
  output reg [HFH_CH_W-1:0] rel_done_channel;
  output reg offer_hold_valid;
  output reg [HFH_CH_W-1:0] offer_hold_channel;

  // RELEASES
  output reg push_valid;
  input wire push_ready;
  output reg [H_W-1:0] push_handle;
  output reg [HFH_CH_W-1:0] push_channel;
  output reg push_good;
  output reg push_bad;
  output reg [HFH_SEQ_W-1:0] push_first;
  output reg [HFH_SEQ_W-1:0] push_seq;
  output reg [HFH_SKIP_W-1:0] push_skip;
  output reg [HFH_CNT_W-1:0] push_count;
  output reg [HFH_SEQ_W-1:0] push_end;
  output reg [HFH_PLEN_W-1:0] push_plen;
  output reg [HFH_POFF_W-1:0] push_poff;
  output reg [HFH_MOFF_W-1:0] push_moff;
  output reg [3:0] push_lenfmt;
  output reg [3:0] push_seqw;
  output reg [HFH_TS_W-1:0] push_time;
  output reg [2:0] push_flags;

  // CHANNEL RESET FREES
  input wire walk_valid;
  output wire walk_ready;
  input wire [K-1:0] walk_mask;
  input wire [K*H_W-1:0] walk_head;
  input wire [K*H_W-1:0] walk_tail;
  output wire free_valid;
  input wire free_ready;
  output wire [H_W-1:0] free_handle;
  output reg force_valid;
  output reg [HFH_CH_W-1:0] force_channel;
  output wire shadow_lost_valid;  // a shadow the store could not keep
  output wire [H_W-1:0] shadow_lost_handle;
  output wire [HFH_CH_W-1:0] shadow_lost_channel;
  input wire shadow_lost_wait;  // the previous report has not gone out

  function automatic [HFH_SEQ_W-1:0] mask_of;
    input [3:0] seqw;
    reg [2:0] top;
    begin
      top = (seqw == 4'd0 || seqw > 4'd8) ? 3'd7 : seqw[2:0] - 3'd1;
      mask_of = {HFH_SEQ_W{1'b1}} >> {3'd7 - top, 3'b000};
    end
  endfunction

  // RAMS
  wire [DESC_W-1:0] desc_wdata = {
    desc_recovered,
    desc_time,
    desc_seqw,
    desc_lenfmt,
    desc_moff,
    desc_poff,
    desc_plen,
    desc_count,
    desc_end,
    desc_index,
    desc_first
  };
  wire desc_re;
  wire [H_W-1:0] desc_raddr;
  wire [DESC_W-1:0] desc_rdata;
  wire link_re;
  wire [H_W-1:0] link_raddr;
  wire [H_W-1:0] link_rdata;
  reg [H_W-1:0] read_handle;

  hfh_ram_1r1w #(
      .WIDTH(DESC_W),
      .DEPTH(HFH_HANDLES)
  ) u_desc (
      .clk  (clk),
      .we   (desc_we),
      .waddr(desc_handle),
      .wdata(desc_wdata),
      .re   (desc_re),
      .raddr(desc_raddr),
      .rdata(desc_rdata)
  );

  hfh_ram_1r1w #(
      .WIDTH(H_W),
      .DEPTH(HFH_HANDLES)
  ) u_link (
      .clk  (clk),
      .we   (link_we),
      .waddr(link_addr),
      .wdata(link_data),
      .re   (link_re),
      .raddr(link_raddr),
      .rdata(link_rdata)
  );

  // CHANNEL PICK
  // Channels are served round robin from the one after the last served. The channel that
  // enters the channel pipeline in this cycle must not be offered, and it is known late in
  // the cycle. The first two eligible channels are therefore found from flops alone, and
  // the entering channel only chooses between them.
  reg [ST_W-1:0] state_q;
  reg [ORIGIN_W-1:0] origin_q;
  reg [HFH_CH_W-1:0] last_q;
  reg [CHANNELS-1:0] eligible;
  reg [CHANNELS-1:0] eligible_rel;
  reg [CHANNELS-1:0] upper;  // after last_q, served before the others
  reg [CHANNELS-1:0] upper_first;
  reg [CHANNELS-1:0] upper_second;
  reg [CHANNELS-1:0] lower_first;
  reg [CHANNELS-1:0] lower_second;
  reg [CHANNELS-1:0] first_hot;
  reg [CHANNELS-1:0] second_hot;
  reg [HFH_CH_W-1:0] first_pick;
  reg skip_first;  // the first channel enters the channel pipeline
  reg [HFH_CH_W-1:0] pick;
  reg pick_any;
  reg pick_rel;

  // Lowest and second lowest set bits, one-hot, from a prefix count that stops at two.
  function automatic [2*CHANNELS-1:0] lowest_two;
    input [CHANNELS-1:0] bits;
    reg [CHANNELS-1:0] one_below;
    reg [CHANNELS-1:0] two_below;
    integer span;
    begin
      one_below = bits << 1;
      two_below = {CHANNELS{1'b0}};
      for (span = 1; span < CHANNELS; span = span * 2) begin
        two_below = two_below | (two_below << span) | (one_below & (one_below << span));
        one_below = one_below | (one_below << span);
      end
      lowest_two = {bits & one_below & ~two_below, bits & ~one_below};
    end
  endfunction

  function automatic [HFH_CH_W-1:0] index_of;
    input [CHANNELS-1:0] hot;
    integer c;
    begin
      index_of = {HFH_CH_W{1'b0}};
      for (c = 0; c < CHANNELS; c = c + 1) begin
        index_of = index_of | ({HFH_CH_W{hot[c]}} & c[HFH_CH_W-1:0]);
      end
    end
  endfunction

  function automatic [H_W-1:0] handle_of;
    input [CHANNELS-1:0] hot;
    input [CHANNELS*H_W-1:0] handles;
    integer c;
    begin
      handle_of = {H_W{1'b0}};
      for (c = 0; c < CHANNELS; c = c + 1) begin
        handle_of = handle_of | ({H_W{hot[c]}} & handles[c*H_W+:H_W]);
      end
    end
  endfunction

  always @* begin : b_pick
    integer c;

    // Order from flops
    eligible = ((offer_want & head_valid) | rel_want) & ~busy & ~lock & ~withhold;
    eligible_rel = rel_want & ~(offer_want & head_valid);
    for (c = 0; c < CHANNELS; c = c + 1) begin
      upper[c] = c[HFH_CH_W-1:0] > last_q;
    end
    {upper_second, upper_first} = lowest_two(eligible & upper);
    {lower_second, lower_first} = lowest_two(eligible & ~upper);
    if (|upper_first) begin
      first_hot  = upper_first;
      second_hot = (|upper_second) ? upper_second : lower_first;
    end else begin
      first_hot  = lower_first;
      second_hot = lower_second;
    end
    first_pick = index_of(first_hot);

    // Entering channel
    skip_first = entry_valid && entry_channel == first_pick;
    if (skip_first) begin
      pick = index_of(second_hot);
      pick_any = |second_hot;
      pick_rel = |(second_hot & eligible_rel);
      read_handle = handle_of(second_hot, head_handle);
    end else begin
      pick = first_pick;
      pick_any = |first_hot;
      pick_rel = |(first_hot & eligible_rel);
      read_handle = handle_of(first_hot, head_handle);
    end
  end

  // CANDIDATE STATE
  reg [HFH_CH_W-1:0] chan_q;
  reg [H_W-1:0] next_q;
  reg [DESC_W-1:0] desc_q;
  reg slot_busy_q;  // a source register offer is in flight or its grant is being taken
  reg [SRC_W-1:0] slot_q;
  reg free_q;
  reg next_data_q;  // descriptor after a dropped head on the read port
  reg [H_W-1:0] free_handle_q;
  wire [H_W-1:0] walk_free_handle;
  wire [H_W-1:0] walk_handle;
  wire walk_busy;
  wire walk_read;

  wire can_start = state_q == ST_IDLE && push_ready && !walk_busy && !slot_grant_valid &&
      !shadow_lost_wait;
  wire start_slot = can_start && slot_offer_valid && !slot_busy_q &&
      !(withhold[slot_offer_channel] && !slot_offer_start);
  wire start_chan = can_start && !start_slot && pick_any;
  wire start_head = start_chan && !pick_rel;

  assign slot_offer_taken = start_slot;

  // READ PORTS
  // The reset walk reads links only in cycles when no head is read.
  assign desc_re = start_head || state_q == ST_NEXT;
  assign desc_raddr = state_q == ST_NEXT ? next_q : read_handle;
  assign link_re = start_head || walk_read;
  assign link_raddr = start_head ? read_handle : walk_handle;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      origin_q <= FROM_HEAD;
      last_q <= {HFH_CH_W{1'b0}};
      lock <= {CHANNELS{1'b0}};
      hold_cand_valid <= 1'b0;
      slot_busy_q <= 1'b0;
      free_q <= 1'b0;
      next_data_q <= 1'b0;
    end else if (clear) begin
      state_q <= ST_IDLE;
      next_data_q <= 1'b0;
      lock <= {CHANNELS{1'b0}};
      hold_cand_valid <= 1'b0;
      slot_busy_q <= 1'b0;
      free_q <= 1'b0;
    end else begin
      next_data_q <= state_q == ST_NEXT;
      if (slot_grant_valid) begin
        slot_busy_q <= 1'b0;
      end
      case (state_q)
        ST_IDLE: begin
          if (start_slot) begin
            origin_q <= FROM_SLOT;
            slot_busy_q <= 1'b1;
            hold_cand_valid <= 1'b1;
            state_q <= ST_CAND;
          end else if (start_chan) begin
            origin_q <= pick_rel ? FROM_RANGE : FROM_HEAD;
            lock[pick] <= 1'b1;
            last_q <= pick;
            hold_cand_valid <= pick_rel;
            state_q <= pick_rel ? ST_CAND : ST_READ;
          end
        end
        ST_READ: begin
          state_q <= ST_LOAD;
        end
        ST_LOAD: begin
          // A packet the store could not keep is dropped at the head. A head of a channel
          // that became withheld since its pick is not offered, and stays.
          if (handle_failed[hold_cand_handle]) begin
            free_q  <= 1'b1;
            state_q <= ST_NEXT;
          end else if (withhold_now[chan_q]) begin
            state_q <= ST_POST;
          end else begin
            hold_cand_valid <= 1'b1;
            state_q <= ST_CAND;
          end
        end
        ST_CAND: begin
          if (hold_cand_ready) begin
            hold_cand_valid <= 1'b0;
            state_q <= ST_WAIT;
          end
        end
        ST_WAIT: begin
          // A head answered SHADOW stays at the head like one answered HOLD. The winner's
          // check wakes the channel, and the next offer is then discarded or released.
          if (arb_grant_valid) begin
            if (origin_q == FROM_HEAD && arb_grant_action == HFH_ACT_DISCARD) begin
              free_q  <= 1'b1;
              state_q <= ST_FREE;
            end else begin
              state_q <= ST_POST;
            end
          end
        end
        ST_POST: begin
          // The channel stays locked until the grant's segment update has been written.
          if (origin_q != FROM_SLOT) begin
            lock[chan_q] <= 1'b0;
          end
          state_q <= ST_IDLE;
        end
        ST_NEXT: begin
          // The free of a dropped head is visible from this cycle, so a taken free must be
          // cleared here too, or ST_FREE sends it again.
          if (free_ready) begin
            free_q <= 1'b0;
          end
          state_q <= ST_FREE;
        end
        default: begin
          // The channel stays locked until the segment update of a dropped head is sent.
          if (free_ready) begin
            free_q <= 1'b0;
          end
          if ((!free_q || free_ready) && !next_data_q) begin
            lock[chan_q] <= 1'b0;
            state_q <= ST_IDLE;
          end
        end
      endcase
    end
  end

  // CANDIDATE FIELDS
  always @(posedge clk) begin
    if (start_slot) begin
      chan_q <= slot_offer_channel;
      slot_q <= slot_offer_slot;
      hold_cand_release <= 1'b0;
      hold_cand_channel <= slot_offer_channel;
      hold_cand_handle <= slot_offer_handle;
      hold_cand_seq <= slot_offer_first;
      hold_cand_count <= slot_offer_count;
      hold_cand_index <= {HFH_CNT_W{1'b0}};
      hold_cand_good <= slot_offer_start;
      hold_cand_start <= slot_offer_start;
      hold_cand_recovered <= slot_offer_recovered;
      desc_q[D_FIRST+:HFH_SEQ_W] <= slot_offer_first;
      desc_q[D_INDEX+:HFH_CNT_W] <= {HFH_CNT_W{1'b0}};
      desc_q[D_END+:HFH_SEQ_W] <= slot_offer_end;
      desc_q[D_COUNT+:HFH_CNT_W] <= slot_offer_count;
      desc_q[D_PLEN+:HFH_PLEN_W] <= slot_offer_plen;
      desc_q[D_POFF+:HFH_POFF_W] <= slot_offer_poff;
      desc_q[D_MOFF+:HFH_MOFF_W] <= slot_offer_moff;
      desc_q[D_LENFMT+:4] <= slot_offer_lenfmt;
      desc_q[D_SEQW+:4] <= slot_offer_seqw;
      desc_q[D_TIME+:HFH_TS_W] <= slot_offer_time;
      desc_q[D_RECOVERED] <= slot_offer_recovered;
    end else if (start_chan) begin
      chan_q <= pick;
      hold_cand_release <= pick_rel;
      hold_cand_channel <= pick;
      hold_cand_handle <= read_handle;
      hold_cand_seq <= rel_end[pick*HFH_SEQ_W+:HFH_SEQ_W];
      hold_cand_count <= {HFH_CNT_W{1'b0}};
      hold_cand_index <= {HFH_CNT_W{1'b0}};
      hold_cand_good <= 1'b1;
      hold_cand_start <= 1'b0;
      hold_cand_recovered <= 1'b0;
    end
    if (state_q == ST_READ) begin
      next_q <= link_rdata;
      desc_q <= desc_rdata;
    end
    if (state_q == ST_LOAD) begin
      // Released messages start at the first one not yet delivered.
      hold_cand_seq <= (desc_q[D_FIRST+:HFH_SEQ_W] +
          {{(HFH_SEQ_W - HFH_CNT_W) {1'b0}}, desc_q[D_INDEX+:HFH_CNT_W]}) &
          mask_of(
          desc_q[D_SEQW+:4]
      );
      hold_cand_count <= desc_q[D_COUNT+:HFH_CNT_W] - desc_q[D_INDEX+:HFH_CNT_W];
      hold_cand_index <= desc_q[D_INDEX+:HFH_CNT_W];
      hold_cand_recovered <= desc_q[D_RECOVERED];
      free_handle_q <= hold_cand_handle;
    end
    if (state_q == ST_WAIT) begin
      free_handle_q <= hold_cand_handle;
    end
  end

  // GRANTS
  wire grant_now = state_q == ST_WAIT && arb_grant_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pop_valid <= 1'b0;
      rel_done_valid <= 1'b0;
      offer_hold_valid <= 1'b0;
      push_valid <= 1'b0;
      slot_grant_valid <= 1'b0;
      slot_grant_lost <= 1'b0;
      force_valid <= 1'b0;
    end else if (clear) begin
      pop_valid <= 1'b0;
      rel_done_valid <= 1'b0;
      offer_hold_valid <= 1'b0;
      push_valid <= 1'b0;
      slot_grant_valid <= 1'b0;
      force_valid <= 1'b0;
    end else begin
      pop_valid <= (grant_now && origin_q == FROM_HEAD && (arb_grant_action == HFH_ACT_DIRECT ||
          arb_grant_action == HFH_ACT_DISCARD)) || next_data_q;
      rel_done_valid <= grant_now && origin_q == FROM_RANGE && arb_grant_action == HFH_ACT_DIRECT;
      offer_hold_valid <= grant_now && origin_q != FROM_SLOT &&
          (arb_grant_action == HFH_ACT_HOLD || arb_grant_action == HFH_ACT_SHADOW ||
           (origin_q == FROM_RANGE && arb_grant_action != HFH_ACT_DIRECT));
      push_valid <= grant_now && origin_q != FROM_RANGE && arb_grant_action == HFH_ACT_DIRECT;
      slot_grant_valid <= grant_now && origin_q == FROM_SLOT;
      slot_grant_lost <= handle_failed[hold_cand_handle];
      force_valid <= state_q == ST_LOAD && handle_failed[hold_cand_handle];
    end
  end

  always @(posedge clk) begin
    pop_channel <= chan_q;
    pop_next <= next_q;
    // After a dropped head the segment starts where the next packet's undelivered messages
    // start, which may lie below the dropped packet's end.
    pop_end <= next_data_q ? (desc_rdata[D_FIRST+:HFH_SEQ_W] +
        {{(HFH_SEQ_W - HFH_CNT_W) {1'b0}}, desc_rdata[D_INDEX+:HFH_CNT_W]}) &
        mask_of(
        desc_rdata[D_SEQW+:4]
    ) : desc_q[D_END+:HFH_SEQ_W];
    pop_keep_offer <= state_q == ST_WAIT;
    rel_done_channel <= chan_q;
    offer_hold_channel <= chan_q;
    force_channel <= chan_q;
    slot_grant_slot <= slot_q;
    slot_grant_action <= arb_grant_action;
    slot_grant_winner <= arb_grant_winner;
    push_handle <= hold_cand_handle;
    push_channel <= chan_q;
    // A check that arrives in the grant cycle goes with the release, good or bad.
    push_good <= origin_q == FROM_HEAD || (slot_offer_res && !slot_offer_bad);
    push_bad <= origin_q == FROM_SLOT && slot_offer_bad;
    push_first <= desc_q[D_FIRST+:HFH_SEQ_W];
    push_seq <= arb_grant_seq;
    push_skip <= arb_grant_skip;
    push_count <= desc_q[D_COUNT+:HFH_CNT_W];
    push_end <= desc_q[D_END+:HFH_SEQ_W];
    push_plen <= desc_q[D_PLEN+:HFH_PLEN_W];
    push_poff <= desc_q[D_POFF+:HFH_POFF_W];
    push_moff <= desc_q[D_MOFF+:HFH_MOFF_W];
    push_lenfmt <= desc_q[D_LENFMT+:4];
    push_seqw <= desc_q[D_SEQW+:4];
    push_time <= desc_q[D_TIME+:HFH_TS_W];
    push_flags <= arb_grant_flags;
  end

  // SHADOWS THE STORE COULD NOT KEEP
  // Heads placed as shadows or answered SHADOW are marked by handle, so a head dropped for
  // its store failure is reported once.
  reg [HFH_HANDLES-1:0] kept_shadow_q;
  wire grant_shadow = grant_now && arb_grant_action == HFH_ACT_SHADOW;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kept_shadow_q <= {HFH_HANDLES{1'b0}};
    end else if (clear) begin
      kept_shadow_q <= {HFH_HANDLES{1'b0}};
    end else begin
      if (desc_we) begin
        kept_shadow_q[desc_handle] <= desc_report;
      end
      if (grant_shadow && origin_q == FROM_HEAD) begin
        kept_shadow_q[hold_cand_handle] <= !handle_failed[hold_cand_handle];
      end
    end
  end

  assign shadow_lost_valid = (grant_shadow && handle_failed[hold_cand_handle]) ||
      (state_q == ST_LOAD && handle_failed[hold_cand_handle] && kept_shadow_q[hold_cand_handle]);
  assign shadow_lost_handle = hold_cand_handle;
  assign shadow_lost_channel = chan_q;

  // CHANNEL RESET WALK
  wire walk_free;

  hfh_hold_walk u_walk (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (clear),
      .walk_valid (walk_valid),
      .walk_ready (walk_ready),
      .walk_mask  (walk_mask),
      .walk_head  (walk_head),
      .walk_tail  (walk_tail),
      .offer_idle (state_q == ST_IDLE),
      .busy       (walk_busy),
      .head_read  (start_head),
      .link_read  (walk_read),
      .link_handle(walk_handle),
      .link_rdata (link_rdata),
      .free_valid (walk_free),
      .free_busy  (free_q),
      .free_ready (free_ready),
      .free_handle(walk_free_handle)
  );

  assign free_valid  = free_q || walk_free;
  assign free_handle = free_q ? free_handle_q : walk_free_handle;

endmodule
