// Hold session switch: new-session packets kept apart until their channel's old session drains.

module hfh_hold_session (
    clk,
    rst_n,
    clear,
    push_valid,
    push_ready,
    push_data,
    push_handle,
    push_channel,
    push_first,
    push_top,
    started,
    claim,
    drain,
    drain_wake_valid,
    drain_wake_channel,
    dec_new,
    dec_channel,
    slot_open,
    slot_calc,
    slot_after,
    slot_channel,
    slot_first,
    old_busy,
    arb_wake,
    chan_clear_valid,
    chan_clear_channel,
    offer_valid,
    offer_data,
    offer_taken,
    offer_wait,
    grant_valid,
    grant_action,
    promote_valid,
    promote_ready,
    promote_data,
    free_valid,
    free_ready,
    free_handle
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hfh_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Channels kept in state; smaller only for formal runs
  parameter integer CHANNELS = HFH_CHANNELS;
  // Placement request fields, carried through unchanged
  parameter integer DATA_W = 8;

  localparam S = HFH_SOURCES;
  localparam H_W = HFH_HANDLE_W;
  localparam ST_W = 3;
  localparam [ST_W-1:0] ST_IDLE = 3'd0;
  localparam [ST_W-1:0] ST_READ = 3'd1;
  localparam [ST_W-1:0] ST_LOAD = 3'd2;
  localparam [ST_W-1:0] ST_OFFER = 3'd3;
  localparam [ST_W-1:0] ST_WAIT = 3'd4;
  localparam W_W = 2;
  localparam [W_W-1:0] W_IDLE = 2'd0;
  localparam [W_W-1:0] W_READ = 2'd1;
  localparam [W_W-1:0] W_DATA = 2'd2;
  localparam [W_W-1:0] W_OUT = 2'd3;

  input wire clk;
  input wire rst_n;
  input wire clear;

  // SETTLED NEW-SESSION PACKETS
  input wire push_valid;
  output wire push_ready;
  input wire [DATA_W-1:0] push_data;
  input wire [H_W-1:0] push_handle;
  input wire [HFH_CH_W-1:0] push_channel;
  input wire [HFH_SEQ_W-1:0] push_first;
  input wire [2:0] push_top;
  output reg [CHANNELS-1:0] started;  // packets of the started session are still to be placed
  output wire [CHANNELS-1:0] claim;  // started, or its start granted this cycle
  output reg [CHANNELS-1:0] drain;  // switch committed, old session draining
  output reg drain_wake_valid;
  output reg [HFH_CH_W-1:0] drain_wake_channel;

  // NEW-SESSION PACKETS NOT YET HERE
  input wire [S-1:0] dec_new;  // decided this cycle
  input wire [S*HFH_CH_W-1:0] dec_channel;
  input wire [S-1:0] slot_open;
  input wire [S-1:0] slot_calc;
  input wire [S-1:0] slot_after;  // decided after the start of its channel
  input wire [S*HFH_CH_W-1:0] slot_channel;
  input wire [S*HFH_SEQ_W-1:0] slot_first;

  // CHANNEL STATE
  input wire [CHANNELS-1:0] old_busy;
  input wire [HFH_CHANNELS-1:0] arb_wake;
  input wire chan_clear_valid;
  input wire [HFH_CH_W-1:0] chan_clear_channel;

  // START OFFER
  output wire offer_valid;
  output wire [DATA_W-1:0] offer_data;
  input wire offer_taken;
  output wire offer_wait;  // a start offer waits for its grant
  input wire grant_valid;
  input wire [HFH_ACT_W-1:0] grant_action;

  // PLACEMENTS AFTER THE START, FREES
  output wire promote_valid;
  input wire promote_ready;
  output wire [DATA_W-1:0] promote_data;
  output wire free_valid;
  input wire free_ready;
  output wire [H_W-1:0] free_handle;

  function seq_before;
    input [HFH_SEQ_W-1:0] a;
    input [HFH_SEQ_W-1:0] b;
    input [2:0] top;
    reg [HFH_SEQ_W-1:0] diff;
    begin
      diff = a - b;
      seq_before = diff[{top, 3'b111}];
    end
  endfunction

  // PER-CHANNEL LISTS
  // The waiting packets of a channel form a list through the link RAM. Its head is always
  // the lowest packet, because a push below the head is put in front and any other push
  // goes to the tail, so the start offer needs no search. A list that must be walked (the
  // rest of a started session, or packets to free) moves to the channel's pending walk,
  // and the list is free for the next switch at once.
  reg [CHANNELS-1:0] list_valid_q;
  reg [CHANNELS*H_W-1:0] list_head_q;
  reg [CHANNELS*H_W-1:0] list_tail_q;
  reg [CHANNELS*HFH_SEQ_W-1:0] low_first_q;
  reg [CHANNELS*3-1:0] low_top_q;
  reg [CHANNELS-1:0] pend_valid_q;
  reg [CHANNELS-1:0] pend_drop_q;
  reg [CHANNELS-1:0] pend_skip_valid_q;
  reg [CHANNELS*H_W-1:0] pend_skip_q;  // the started packet, released already
  reg [CHANNELS*H_W-1:0] pend_head_q;
  reg [CHANNELS*H_W-1:0] pend_tail_q;
  reg [CHANNELS-1:0] wait_q;  // start answered HOLD, retried after a wake

  // RAMS
  // Packet fields are kept by handle, and the link of a handle names the next packet of
  // its list.
  wire data_re;
  wire [H_W-1:0] data_raddr;
  wire [DATA_W-1:0] data_rdata;
  reg link_we;
  reg [H_W-1:0] link_waddr;
  reg [H_W-1:0] link_wdata;
  wire link_re;
  wire [H_W-1:0] link_rdata;
  wire push_fire = push_valid && push_ready;

  hfh_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(HFH_HANDLES)
  ) u_data (
      .clk  (clk),
      .we   (push_fire),
      .waddr(push_handle),
      .wdata(push_data),
      .re   (data_re),
      .raddr(data_raddr),
      .rdata(data_rdata)
  );

  reg [H_W-1:0] walk_cur_q;

  hfh_ram_1r1w #(
      .WIDTH(H_W),
      .DEPTH(HFH_HANDLES)
  ) u_link (
      .clk  (clk),
      .we   (link_we),
      .waddr(link_waddr),
      .wdata(link_wdata),
      .re   (link_re),
      .raddr(walk_cur_q),
      .rdata(link_rdata)
  );

  // PUSH REGISTER
  // A push is registered first, so the compare with the channel's head starts from flops.
  reg push_q;
  reg push_drop_q;  // its channel was reset while it waited
  reg [H_W-1:0] push_handle_q;
  reg [HFH_CH_W-1:0] push_channel_q;
  reg [HFH_SEQ_W-1:0] push_first_q;
  reg [2:0] push_top_q;

  // START SEARCH STATE
  reg [ST_W-1:0] state_q;
  reg [H_W-1:0] cand_q;
  reg [HFH_CH_W-1:0] chan_q;
  reg [HFH_SEQ_W-1:0] cand_first_q;
  reg [2:0] cand_top_q;
  reg [DATA_W-1:0] cand_data_q;
  reg cand_gone_q;  // the channel was reset during the search
  reg cand_woken_q;  // arb_wake of the channel seen since the offer went out
  reg [HFH_CH_W-1:0] last_q;
  reg [S-1:0] open_below_q;

  // WALK STATE
  reg [W_W-1:0] walk_q;
  reg [HFH_CH_W-1:0] walk_chan_q;
  reg [H_W-1:0] walk_tail_q;
  reg walk_drop_q;
  reg walk_skip_valid_q;
  reg [H_W-1:0] walk_skip_q;
  reg [H_W-1:0] walk_next_q;
  reg [DATA_W-1:0] walk_data_q;

  // ONE-HOT CHANNELS
  reg [CHANNELS-1:0] clear_hot;
  reg [CHANNELS-1:0] push_hot;
  reg [CHANNELS-1:0] cand_hot;
  reg [CHANNELS-1:0] walk_hot;

  always @* begin
    clear_hot = {CHANNELS{1'b0}};
    push_hot = {CHANNELS{1'b0}};
    cand_hot = {CHANNELS{1'b0}};
    walk_hot = {CHANNELS{1'b0}};
    clear_hot[chan_clear_channel] = chan_clear_valid;
    push_hot[push_channel_q] = push_q;
    cand_hot[chan_q] = 1'b1;
    walk_hot[walk_chan_q] = walk_q != W_IDLE;
  end

  // GRANTS
  wire grant_direct = state_q == ST_WAIT && grant_valid && grant_action == HFH_ACT_DIRECT;
  wire grant_hold = state_q == ST_WAIT && grant_valid && grant_action == HFH_ACT_HOLD;
  wire grant_drop = state_q == ST_WAIT && grant_valid && !grant_direct && !grant_hold;
  wire grant_apply = grant_valid && state_q == ST_WAIT && !cand_gone_q &&
      !(chan_clear_valid && chan_clear_channel == chan_q);

  assign claim = started | (cand_hot & {CHANNELS{grant_direct}});

  // PUSH PROCESSING
  // Pushes stop while a start offer of their channel is out, so the offered packet stays
  // the head until its grant, and in the grant cycle, so a packet of the started session
  // is placed and never listed. A channel reset may need the link port, so a registered
  // push waits through it.
  wire [H_W-1:0] push_list_head = list_head_q[push_channel_q*H_W+:H_W];
  wire [H_W-1:0] push_list_tail = list_tail_q[push_channel_q*H_W+:H_W];
  wire push_list_valid = list_valid_q[push_channel_q];
  wire push_lower = seq_before(
      push_first_q, low_first_q[push_channel_q*HFH_SEQ_W+:HFH_SEQ_W], push_top_q
  );
  wire push_do = push_q && !push_drop_q && !chan_clear_valid;
  wire push_free = push_q && push_drop_q;
  wire push_front = !push_list_valid || push_lower;
  wire push_blocked = (state_q == ST_OFFER || state_q == ST_WAIT) && push_channel == chan_q;

  assign push_ready = !push_q && !push_blocked && !grant_valid;

  // CHANNEL RESET SPLICE
  // A reset channel with a walk still pending gets its list appended to that walk.
  wire [H_W-1:0] clear_pend_tail = pend_tail_q[chan_clear_channel*H_W+:H_W];
  wire [H_W-1:0] clear_list_head = list_head_q[chan_clear_channel*H_W+:H_W];
  wire clear_splice = chan_clear_valid && pend_valid_q[chan_clear_channel] &&
      list_valid_q[chan_clear_channel];

  always @* begin
    link_we = 1'b0;
    link_waddr = push_list_tail;
    link_wdata = push_handle_q;
    if (clear_splice) begin
      link_we = 1'b1;
      link_waddr = clear_pend_tail;
      link_wdata = clear_list_head;
    end else if (push_do && push_list_valid) begin
      link_we = 1'b1;
      link_waddr = push_lower ? push_handle_q : push_list_tail;
      link_wdata = push_lower ? push_list_head : push_handle_q;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_q <= 1'b0;
      push_drop_q <= 1'b0;
    end else if (clear) begin
      push_q <= 1'b0;
      push_drop_q <= 1'b0;
    end else begin
      if (push_fire) begin
        push_q <= 1'b1;
        push_drop_q <= 1'b0;
      end else if (push_do || (push_free && free_ready)) begin
        push_q <= 1'b0;
      end
      if (push_q && chan_clear_valid && chan_clear_channel == push_channel_q) begin
        push_drop_q <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (push_fire) begin
      push_handle_q  <= push_handle;
      push_channel_q <= push_channel;
      push_first_q   <= push_first;
      push_top_q     <= push_top;
    end
  end

  // WALKS
  // One pending walk is served at a time, one packet per three cycles: promoted to the
  // placement queue, or freed. The search has the data RAM's read port first.
  reg [HFH_CH_W-1:0] walk_pick;

  always @* begin : b_walk_pick
    integer c;

    walk_pick = {HFH_CH_W{1'b0}};
    for (c = CHANNELS - 1; c >= 0; c = c - 1) begin
      if (pend_valid_q[c]) begin
        walk_pick = c[HFH_CH_W-1:0];
      end
    end
  end

  wire walk_load = walk_q == W_IDLE && |pend_valid_q && !chan_clear_valid;
  wire walk_read = walk_q == W_READ && state_q != ST_READ;
  wire walk_skip_now = walk_skip_valid_q && walk_cur_q == walk_skip_q;
  wire walk_drop_now = walk_drop_q || (chan_clear_valid && chan_clear_channel == walk_chan_q);
  wire walk_out = walk_q == W_OUT;

  assign promote_valid = walk_out && !walk_skip_now && !walk_drop_now;
  assign promote_data = walk_data_q;
  assign free_valid = push_free || (walk_out && !walk_skip_now && walk_drop_q);
  assign free_handle = push_free ? push_handle_q : walk_cur_q;

  wire walk_step = walk_out && (walk_skip_now || (walk_drop_q ? free_ready && !push_free :
      !walk_drop_now && promote_ready));

  assign link_re = walk_read;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_q <= W_IDLE;
    end else if (clear) begin
      walk_q <= W_IDLE;
    end else begin
      case (walk_q)
        W_IDLE: begin
          if (walk_load) begin
            walk_q <= W_READ;
          end
        end
        W_READ: begin
          if (walk_read) begin
            walk_q <= W_DATA;
          end
        end
        W_DATA: begin
          walk_q <= W_OUT;
        end
        default: begin
          if (walk_step) begin
            walk_q <= walk_cur_q == walk_tail_q ? W_IDLE : W_READ;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (walk_load) begin
      walk_chan_q <= walk_pick;
      walk_cur_q <= pend_head_q[walk_pick*H_W+:H_W];
      walk_tail_q <= pend_tail_q[walk_pick*H_W+:H_W];
      walk_drop_q <= pend_drop_q[walk_pick];
      walk_skip_valid_q <= pend_skip_valid_q[walk_pick];
      walk_skip_q <= pend_skip_q[walk_pick*H_W+:H_W];
    end
    if (walk_q != W_IDLE && chan_clear_valid && chan_clear_channel == walk_chan_q) begin
      walk_drop_q <= 1'b1;
    end
    if (walk_q == W_DATA) begin
      walk_data_q <= data_rdata;
      walk_next_q <= link_rdata;
    end
    if (walk_step && walk_cur_q != walk_tail_q) begin
      walk_cur_q <= walk_next_q;
    end
  end

  // START SEARCH
  // A channel may start once its old session has drained and nothing of the session
  // started before is left to place. Channels are tried round robin.
  reg [CHANNELS-1:0] ready;
  /* verilator lint_off UNUSEDSIGNAL */
  reg [2*CHANNELS-1:0] doubled;  // only the low half is used after the shift
  /* verilator lint_on UNUSEDSIGNAL */
  reg [CHANNELS-1:0] rotated;
  reg [HFH_CH_W:0] rotate;
  reg [HFH_CH_W:0] offset;
  reg [HFH_CH_W+1:0] sum;
  reg [HFH_CH_W-1:0] pick;
  localparam [HFH_CH_W:0] CH_COUNT = CHANNELS[HFH_CH_W:0];
  localparam [HFH_CH_W+1:0] CH_COUNT2 = CHANNELS[HFH_CH_W+1:0];

  always @* begin : b_pick
    integer k;

    ready = list_valid_q & drain & ~old_busy & ~wait_q & ~started & ~pend_valid_q & ~walk_hot &
        ~push_hot & ~clear_hot;
    rotate = {1'b0, last_q} + 1'b1;
    if (rotate >= CH_COUNT) begin
      rotate = rotate - CH_COUNT;
    end
    doubled = {ready, ready} >> rotate;
    rotated = doubled[CHANNELS-1:0];
    offset  = {(HFH_CH_W + 1) {1'b0}};
    for (k = CHANNELS - 1; k >= 0; k = k - 1) begin
      if (rotated[k]) begin
        offset = k[HFH_CH_W:0];
      end
    end
    sum = {1'b0, rotate} + {1'b0, offset};
    if (sum >= CH_COUNT2) begin
      sum = sum - CH_COUNT2;
    end
    pick = sum[HFH_CH_W-1:0];
  end

  assign data_re = state_q == ST_READ || walk_read;
  assign data_raddr = state_q == ST_READ ? cand_q : walk_cur_q;

  // New-session packets of the channel still in a source register are compared in every
  // cycle. One whose first is not known yet, or one about to be listed, blocks the offer.
  reg [S-1:0] open_below;
  reg open_now;

  always @* begin : b_open
    integer g;

    open_now = push_q && push_channel_q == chan_q;
    for (g = 0; g < S; g = g + 1) begin
      open_below[g] = slot_channel[g*HFH_CH_W+:HFH_CH_W] == chan_q && (slot_calc[g] ||
          (slot_open[g] && seq_before(slot_first[g*HFH_SEQ_W+:HFH_SEQ_W], cand_first_q, cand_top_q))
          );
      if ((dec_new[g] && dec_channel[g*HFH_CH_W+:HFH_CH_W] == chan_q) ||
          (slot_calc[g] && slot_channel[g*HFH_CH_W+:HFH_CH_W] == chan_q)) begin
        open_now = 1'b1;
      end
    end
  end

  wire cand_ok = list_valid_q[chan_q] && list_head_q[chan_q*H_W+:H_W] == cand_q && drain[chan_q] &&
      !old_busy[chan_q] && !wait_q[chan_q] && !cand_gone_q;

  assign offer_valid = state_q == ST_OFFER && cand_ok && !(|open_below_q) && !open_now;
  assign offer_data  = cand_data_q;
  assign offer_wait  = state_q == ST_WAIT;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      last_q <= {HFH_CH_W{1'b0}};
      cand_gone_q <= 1'b0;
      cand_woken_q <= 1'b0;
    end else if (clear) begin
      state_q <= ST_IDLE;
      cand_gone_q <= 1'b0;
      cand_woken_q <= 1'b0;
    end else begin
      if (state_q == ST_IDLE) begin
        cand_gone_q <= 1'b0;
      end else if (chan_clear_valid && chan_clear_channel == chan_q) begin
        cand_gone_q <= 1'b1;
      end
      if (state_q != ST_OFFER && state_q != ST_WAIT) begin
        cand_woken_q <= 1'b0;
      end else if (arb_wake[chan_q]) begin
        cand_woken_q <= 1'b1;
      end
      case (state_q)
        ST_IDLE: begin
          if (|ready) begin
            last_q  <= pick;
            state_q <= ST_READ;
          end
        end
        ST_READ: begin
          state_q <= ST_LOAD;
        end
        ST_LOAD: begin
          state_q <= cand_ok ? ST_OFFER : ST_IDLE;
        end
        ST_OFFER: begin
          if (offer_taken) begin
            state_q <= ST_WAIT;
          end else if (!cand_ok || (|open_below_q)) begin
            state_q <= ST_IDLE;
          end
        end
        default: begin
          if (grant_valid) begin
            state_q <= ST_IDLE;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (state_q == ST_IDLE) begin
      chan_q <= pick;
      cand_q <= list_head_q[pick*H_W+:H_W];
      cand_first_q <= low_first_q[pick*HFH_SEQ_W+:HFH_SEQ_W];
      cand_top_q <= low_top_q[pick*3+:3];
    end
    if (state_q == ST_LOAD) begin
      cand_data_q <= data_rdata;
    end
    open_below_q <= open_below;
  end

  // CHANNEL LISTS AND WALKS
  // A reset comes before a grant of the same channel, and a registered push never meets
  // either on its own channel.
  wire [CHANNELS-1:0] walk_pick_hot = pend_valid_q & (~pend_valid_q + 1'b1) & {CHANNELS{walk_load}};
  wire [CHANNELS-1:0] grant_hot = cand_hot & {CHANNELS{grant_apply && !grant_hold}};
  wire [CHANNELS-1:0] push_do_hot = push_hot & {CHANNELS{push_do}};
  wire grant_walk = grant_drop || list_head_q[chan_q*H_W+:H_W] != list_tail_q[chan_q*H_W+:H_W];

  always @(posedge clk or negedge rst_n) begin : b_lists
    integer c;

    if (!rst_n) begin
      list_valid_q <= {CHANNELS{1'b0}};
      pend_valid_q <= {CHANNELS{1'b0}};
      pend_drop_q <= {CHANNELS{1'b0}};
      pend_skip_valid_q <= {CHANNELS{1'b0}};
    end else if (clear) begin
      list_valid_q <= {CHANNELS{1'b0}};
      pend_valid_q <= {CHANNELS{1'b0}};
      pend_drop_q <= {CHANNELS{1'b0}};
      pend_skip_valid_q <= {CHANNELS{1'b0}};
    end else begin
      for (c = 0; c < CHANNELS; c = c + 1) begin
        if (walk_pick_hot[c]) begin
          pend_valid_q[c] <= 1'b0;
        end
        if (clear_hot[c]) begin
          list_valid_q[c] <= 1'b0;
          if (pend_valid_q[c] || list_valid_q[c]) begin
            pend_valid_q[c] <= 1'b1;
            pend_drop_q[c]  <= 1'b1;
          end
          if (!pend_valid_q[c]) begin
            pend_skip_valid_q[c] <= 1'b0;
          end
        end else if (grant_hot[c]) begin
          list_valid_q[c] <= 1'b0;
          if (grant_walk) begin
            pend_valid_q[c] <= 1'b1;
            pend_drop_q[c] <= grant_drop;
            pend_skip_valid_q[c] <= grant_direct;
          end
        end else if (push_do_hot[c]) begin
          list_valid_q[c] <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin : b_list_fields
    integer c;

    for (c = 0; c < CHANNELS; c = c + 1) begin
      if (clear_hot[c]) begin
        if (!pend_valid_q[c]) begin
          pend_head_q[c*H_W+:H_W] <= list_head_q[c*H_W+:H_W];
        end
        if (list_valid_q[c]) begin
          pend_tail_q[c*H_W+:H_W] <= list_tail_q[c*H_W+:H_W];
        end
      end else if (grant_hot[c]) begin
        pend_skip_q[c*H_W+:H_W] <= cand_q;
        pend_head_q[c*H_W+:H_W] <= list_head_q[c*H_W+:H_W];
        pend_tail_q[c*H_W+:H_W] <= list_tail_q[c*H_W+:H_W];
      end else if (push_do_hot[c]) begin
        if (push_front) begin
          list_head_q[c*H_W+:H_W] <= push_handle_q;
          low_first_q[c*HFH_SEQ_W+:HFH_SEQ_W] <= push_first_q;
          low_top_q[c*3+:3] <= push_top_q;
        end
        if (!push_list_valid || !push_lower) begin
          list_tail_q[c*H_W+:H_W] <= push_handle_q;
        end
      end
    end
  end

  // CHANNEL FLAGS
  // The first packet listed starts the drain of its channel. The drain ends at the start
  // grant, and the channel stays started until the last packet of that session that was
  // decided before the grant has left for the placement queue. A packet decided after
  // the grant belongs to the next switch and is listed.
  reg [CHANNELS-1:0] left_open;

  always @* begin : b_left
    integer g;

    left_open = pend_valid_q | walk_hot;
    for (g = 0; g < S; g = g + 1) begin
      if ((slot_open[g] || slot_calc[g]) && !slot_after[g]) begin
        left_open[slot_channel[g*HFH_CH_W+:HFH_CH_W]] = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin : b_flags
    integer c;

    if (!rst_n) begin
      started <= {CHANNELS{1'b0}};
      drain <= {CHANNELS{1'b0}};
      wait_q <= {CHANNELS{1'b0}};
      drain_wake_valid <= 1'b0;
      drain_wake_channel <= {HFH_CH_W{1'b0}};
    end else if (clear) begin
      started <= {CHANNELS{1'b0}};
      drain <= {CHANNELS{1'b0}};
      wait_q <= {CHANNELS{1'b0}};
      drain_wake_valid <= 1'b0;
    end else begin
      drain_wake_valid   <= push_do && !drain[push_channel_q];
      drain_wake_channel <= push_channel_q;
      for (c = 0; c < CHANNELS; c = c + 1) begin
        if (clear_hot[c]) begin
          started[c] <= 1'b0;
          drain[c]   <= 1'b0;
          wait_q[c]  <= 1'b0;
        end else begin
          if (grant_apply && grant_direct && cand_hot[c]) begin
            started[c] <= 1'b1;
            drain[c]   <= 1'b0;
          end else if (!left_open[c]) begin
            started[c] <= 1'b0;
          end
          if (push_do && push_hot[c]) begin
            drain[c] <= 1'b1;
          end
          // A wake between the offer and its HOLD answer may be what the arbiter waited
          // for, so the start is tried again at once instead of after the next wake.
          if (grant_apply && grant_hold && cand_hot[c]) begin
            wait_q[c] <= !cand_woken_q && !arb_wake[c];
          end else if (arb_wake[c]) begin
            wait_q[c] <= 1'b0;
          end
        end
      end
    end
  end

endmodule
