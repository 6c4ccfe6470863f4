// Lane buffer: beat RAM that keeps each beat's TUSER, and a flop head, bypassed when empty.

module hfh_msg_lbuf (
    clk,
    rst_n,
    clear,
    resv_take,
    resv_release,
    admit,
    admit_beats,
    space_beats,
    resv_ok,
    wr_valid,
    wr_data,
    wr_keep,
    wr_last,
    wr_user,
    wr_stamp,
    head_valid,
    head_data,
    head_stamp,
    head_pop,
    head_cancel,
    fast_valid,
    fast_data,
    fast_pop,
    ram_count,
    path_idle
);

  `include "hfh_defs.vh"

  parameter integer BUF_DEPTH = 512;
  parameter integer BUF_ADDR_W = 9;
  parameter integer HEAD_DEPTH = 4;
  parameter integer HEAD_ADDR_W = 2;

  localparam BEAT_W = HFH_DATA_W + HFH_KEEP_W + 1;  // {last, keep, data}
  localparam HEAD_W = HFH_OUT_USER_W + BEAT_W;  // {user, last, keep, data}, also the RAM word
  localparam STAMP_W = 5;
  localparam ENTRY_W = STAMP_W + 1 + HEAD_W;  // {fresh, stamp, head word}
  localparam CREDIT_W = BUF_ADDR_W + 1;
  localparam [CREDIT_W-1:0] CREDIT_FULL = BUF_DEPTH[CREDIT_W-1:0];
  localparam [HEAD_ADDR_W:0] HEAD_FULL = HEAD_DEPTH[HEAD_ADDR_W:0];

  input wire clk;
  input wire rst_n;
  input wire clear;

  input wire resv_take;  // one beat for a cancel record
  input wire resv_release;
  input wire admit;
  input wire [CREDIT_W-1:0] admit_beats;
  output wire [CREDIT_W-1:0] space_beats;
  output wire resv_ok;

  input wire wr_valid;
  input wire [HFH_DATA_W-1:0] wr_data;
  input wire [HFH_KEEP_W-1:0] wr_keep;
  input wire wr_last;
  input wire [HFH_OUT_USER_W-1:0] wr_user;
  input wire [STAMP_W-1:0] wr_stamp;

  output wire head_valid;
  output wire [HEAD_W-1:0] head_data;
  output wire [STAMP_W:0] head_stamp;
  input wire head_pop;
  output wire head_cancel;  // the head entry is a cancel record
  output wire fast_valid;
  output wire [HEAD_W-1:0] fast_data;
  input wire fast_pop;  // the cut-through beat was taken

  output wire [CREDIT_W-1:0] ram_count;
  output wire path_idle;

  reg  [  CREDIT_W-1:0] credit_q;
  reg  [BUF_ADDR_W-1:0] ram_wr_q;
  reg  [BUF_ADDR_W-1:0] ram_rd_q;
  reg  [  CREDIT_W-1:0] ram_count_q;
  reg                   inflight_q;
  reg                   msg_in_ram_q;  // the message being written has beats in the RAM
  reg                   taken_q;  // the head entry was sent by cut-through

  wire                  bypass;
  wire                  to_ram;
  wire                  ram_re;
  wire [    HEAD_W-1:0] ram_rdata;
  wire                  head_push;
  wire [   ENTRY_W-1:0] head_push_data;
  wire [   ENTRY_W-1:0] head_entry;
  wire                  head_full;
  wire                  head_empty;
  wire [ HEAD_ADDR_W:0] head_count;
  wire                  head_shown;
  wire                  head_read;

  // WRITE ROUTING
  // A message that has put a beat in the RAM keeps to the RAM, so its beats stay in order.
  assign path_idle = (ram_count_q == {CREDIT_W{1'b0}}) & ~inflight_q;
  assign bypass = wr_valid & path_idle & ~msg_in_ram_q & (head_count < HEAD_FULL);
  assign to_ram = wr_valid & ~bypass;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      msg_in_ram_q <= 1'b0;
    end else if (clear) begin
      msg_in_ram_q <= 1'b0;
    end else if (wr_valid) begin
      msg_in_ram_q <= to_ram & ~wr_last;
    end
  end

  // RAM POINTERS
  assign ram_re = (ram_count_q != {CREDIT_W{1'b0}}) &
      ({1'b0, head_count} + {{HEAD_ADDR_W{1'b0}}, inflight_q} < {1'b0, HEAD_FULL});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_wr_q    <= {BUF_ADDR_W{1'b0}};
      ram_rd_q    <= {BUF_ADDR_W{1'b0}};
      ram_count_q <= {CREDIT_W{1'b0}};
      inflight_q  <= 1'b0;
    end else if (clear) begin
      ram_wr_q    <= {BUF_ADDR_W{1'b0}};
      ram_rd_q    <= {BUF_ADDR_W{1'b0}};
      ram_count_q <= {CREDIT_W{1'b0}};
      inflight_q  <= 1'b0;
    end else begin
      if (to_ram) begin
        ram_wr_q <= ram_wr_q + 1'b1;
      end
      if (ram_re) begin
        ram_rd_q <= ram_rd_q + 1'b1;
      end
      ram_count_q <= ram_count_q + {{(CREDIT_W - 1) {1'b0}}, to_ram} -
          {{(CREDIT_W - 1) {1'b0}}, ram_re};
      inflight_q <= ram_re;
    end
  end

  // Every beat keeps its TUSER word, so the sideband holds as many messages as the RAM holds
  // beats, and short messages cannot run out of sideband before the RAM is full.
  hfh_ram_1r1w #(
      .WIDTH (HEAD_W),
      .DEPTH (BUF_DEPTH),
      .ADDR_W(BUF_ADDR_W)
  ) u_ram (
      .clk  (clk),
      .we   (to_ram),
      .waddr(ram_wr_q),
      .wdata({wr_user, wr_last, wr_keep, wr_data}),
      .re   (ram_re),
      .raddr(ram_rd_q),
      .rdata(ram_rdata)
  );

  // HEAD
  // RAM data goes straight into the head flops, so nothing follows the macro in its cycle.
  // A beat that went through the RAM has waited long, and is marked stale for the scheduler.
  // Every beat that bypasses the RAM is pushed, taken by cut-through or not, so the head's
  // pointers and count do not wait for the scheduler's pick. A taken beat is popped in the
  // next cycle and is never shown. It is the only entry then, because cut-through needs a
  // head with nothing to show.
  assign head_push = bypass | inflight_q;
  assign head_push_data = bypass ? {1'b1, wr_stamp, wr_user, wr_last, wr_keep, wr_data} :
      {1'b0, {STAMP_W{1'b0}}, ram_rdata};

  hfh_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(HEAD_DEPTH)
  ) u_head (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .push     (head_push),
      .push_data(head_push_data),
      .full     (head_full),
      .pop      (head_read | taken_q),
      .pop_data (head_entry),
      .empty    (head_empty),
      .count    (head_count)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_q <= 1'b0;
    end else if (clear) begin
      taken_q <= 1'b0;
    end else begin
      taken_q <= fast_pop;
    end
  end

  assign head_shown  = ~head_empty & ~taken_q;
  assign head_valid  = head_shown;
  assign head_read   = head_pop & head_shown;
  assign head_stamp  = head_entry[ENTRY_W-1:HEAD_W];
  assign head_data   = head_entry[HEAD_W-1:0];
  assign head_cancel = head_shown & head_entry[BEAT_W+HFH_OU_CANCEL];

  // CUT-THROUGH
  // A beat written while the lane shows nothing else may go straight to the output
  // register, from fast_data.
  assign fast_valid = wr_valid & path_idle & ~msg_in_ram_q & ~head_shown;
  assign fast_data  = {wr_user, wr_last, wr_keep, wr_data};

  // CREDITS
  // Credits count free beats not yet promised to an admitted message or to a packet's
  // cancel record.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= CREDIT_FULL;
    end else if (clear) begin
      credit_q <= CREDIT_FULL;
    end else begin
      credit_q <= credit_q - (admit ? admit_beats : {CREDIT_W{1'b0}}) -
          {{(CREDIT_W - 1) {1'b0}}, resv_take} + {{(CREDIT_W - 1) {1'b0}}, resv_release} +
          {{(CREDIT_W - 1) {1'b0}}, bypass} + {{(CREDIT_W - 1) {1'b0}}, ram_re};
    end
  end

  // An admission is applied to the credits one cycle late, so it is subtracted here too.
  assign space_beats = credit_q - (admit ? admit_beats : {CREDIT_W{1'b0}});
  assign resv_ok = (space_beats != {CREDIT_W{1'b0}});
  assign ram_count = ram_count_q;

  wire unused_lbuf = head_full;

endmodule
