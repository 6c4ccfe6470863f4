[gold]
verilog_defaults -add -Igold
read_verilog gold/hfh_arb_cmp.v gold/hfh_arb_fields.v gold/hfh_arb_forward.v gold/hfh_arb_decide_hdr.v gold/hfh_arb_decide.v gold/hfh_arb_rec.v gold/hfh_arb_wb.v gold/hfh_arb_table.v gold/hfh_arb_state.v gold/hfh_arb_out.v gold/hfh_arb_res.v gold/hfh_arb_admit.v gold/hfh_onehot.v gold/hfh_arb_epoch.v gold/hfh_arb_stage1.v gold/hfh_arb.v

[gate]
verilog_defaults -add -Igate
read_verilog gate/hfh_arb_cmp.v gate/hfh_arb_fields.v gate/hfh_arb_forward.v gate/hfh_arb_decide_hdr.v gate/hfh_arb_decide.v gate/hfh_arb_rec.v gate/hfh_arb_wb.v gate/hfh_arb_table.v gate/hfh_arb_state.v gate/hfh_arb_out.v gate/hfh_arb_res.v gate/hfh_arb_admit.v gate/hfh_onehot.v gate/hfh_arb_epoch.v gate/hfh_arb_stage1.v gate/hfh_arb.v

# The proof starts from reset, because the two designs differ in a reset value that is
# never read, and from any other state they do differ. The wrapper holds reset in the
# first cycle, and its start bit stays unmatched so that every partition keeps it.
# CHANNELS is 2 to keep the partitions small. It reaches every per-channel table (state,
# header write stage, admission and epochs), and only port-wide lookups stay at 64.
[script]
read_verilog -sv <<EOT
module arb_start (
    clk,
    rst_n,
    clear,
    quiesce,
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
    chan_prof,
    prof,
    arb_dec_valid,
    arb_dec_action,
    arb_dec_channel,
    arb_dec_seq,
    arb_dec_skip,
    arb_dec_count,
    arb_dec_plen,
    arb_dec_poff,
    arb_dec_moff,
    arb_dec_lenfmt,
    arb_dec_seqw,
    arb_dec_time,
    arb_dec_flags,
    arb_dec_epoch,
    arb_chk_valid,
    arb_chk_bad,
    arb_chk_channel,
    arb_chk_first,
    arb_chk_end,
    arb_chk_time,
    msg_done_valid,
    msg_done_channel,
    chan_rst_valid,
    chan_rst_channel,
    chan_rst_busy,
    arb_chan_clear_valid,
    arb_chan_clear_channel,
    stat_channel,
    stat_expect,
    stat_state,
    arb_event,
    req_chan_open,
    rec_unsolicited,
    sess_rd_channel,
    sess_rd_session,
    arb_fx_event,
    fix_hdr_valid,
    fix_hdr_ready,
    fix_hdr_kind,
    fix_hdr_channel,
    fix_hdr_session,
    fix_hdr_seq,
    fix_hdr_count,
    fix_hdr_plen,
    fix_hdr_time,
    fix_dec_valid,
    fix_dec_action,
    fix_dec_handle,
    fix_dec_channel,
    fix_dec_seq,
    fix_dec_skip,
    fix_dec_count,
    fix_dec_plen,
    fix_dec_poff,
    fix_dec_moff,
    fix_dec_lenfmt,
    fix_dec_seqw,
    fix_dec_time,
    fix_dec_flags,
    fix_chk_valid,
    fix_chk_bad,
    fix_chk_channel,
    fix_chk_first,
    fix_chk_end,
    fix_chk_time,
    arb_dec_handle,
    arb_dec_first,
    arb_dec_winner,
    fix_dec_winner,
    hold_hdl_valid,
    hold_hdl_handle,
    arb_res_valid,
    arb_res_bad,
    arb_res_handle,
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
    hold_exp_channel,
    arb_exp_value,
    arb_wake,
    msg_admit_valid,
    msg_admit_divert,
    msg_admit_index,
    msg_admit_channel,
    msg_admit_follow,
    hold_chan_busy,
    hold_shadow_lost_valid,
    hold_shadow_lost_handle
);
  `include "hfh_defs.vh"
  localparam L = HFH_LINES;
  localparam H_W = HFH_HANDLE_W;
  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire quiesce;
  input wire [L-1:0] rx_hdr_valid;
  input wire [L*HFH_KIND_W-1:0] rx_hdr_kind;
  input wire [L*HFH_CH_W-1:0] rx_hdr_channel;
  input wire [L*HFH_SESS_W-1:0] rx_hdr_session;
  input wire [L*HFH_SEQ_W-1:0] rx_hdr_seq;
  input wire [L*HFH_CNT_W-1:0] rx_hdr_count;
  input wire [L*HFH_PLEN_W-1:0] rx_hdr_plen;
  input wire [L*HFH_POFF_W-1:0] rx_hdr_poff;
  input wire [L*HFH_TS_W-1:0] rx_hdr_time;
  input wire [L*HFH_TAG_W-1:0] rx_hdr_tag;
  input wire [L*32-1:0] rx_hdr_fec;
  input wire [L-1:0] rx_fc_valid;
  input wire [L-1:0] rx_fc_bad;
  input wire [L*HFH_TAG_W-1:0] rx_fc_tag;
  input wire [HFH_CHANNELS*HFH_PROF_IDX_W-1:0] chan_prof;
  input wire [HFH_PROFILES*HFH_PROF_W-1:0] prof;
  output wire [L-1:0] arb_dec_valid;
  output wire [L*HFH_ACT_W-1:0] arb_dec_action;
  output wire [L*HFH_CH_W-1:0] arb_dec_channel;
  output wire [L*HFH_SEQ_W-1:0] arb_dec_seq;
  output wire [L*HFH_SKIP_W-1:0] arb_dec_skip;
  output wire [L*HFH_CNT_W-1:0] arb_dec_count;
  output wire [L*HFH_PLEN_W-1:0] arb_dec_plen;
  output wire [L*HFH_POFF_W-1:0] arb_dec_poff;
  output wire [L*HFH_MOFF_W-1:0] arb_dec_moff;
  output wire [L*4-1:0] arb_dec_lenfmt;
  output wire [L*4-1:0] arb_dec_seqw;
  output wire [L*HFH_TS_W-1:0] arb_dec_time;
  output wire [L*3-1:0] arb_dec_flags;
  output wire [L-1:0] arb_dec_epoch;
  output wire [L-1:0] arb_chk_valid;
  output wire [L-1:0] arb_chk_bad;
  output wire [L*HFH_CH_W-1:0] arb_chk_channel;
  output wire [L*HFH_SEQ_W-1:0] arb_chk_first;
  output wire [L*HFH_SEQ_W-1:0] arb_chk_end;
  output wire [L*HFH_TS_W-1:0] arb_chk_time;
  input wire [HFH_LANES-1:0] msg_done_valid;
  input wire [HFH_LANES*HFH_CH_W-1:0] msg_done_channel;
  input wire chan_rst_valid;
  input wire [HFH_CH_W-1:0] chan_rst_channel;
  output wire chan_rst_busy;
  output wire arb_chan_clear_valid;
  output wire [HFH_CH_W-1:0] arb_chan_clear_channel;
  input wire [HFH_CH_W-1:0] stat_channel;
  output wire [HFH_SEQ_W-1:0] stat_expect;
  output wire [7:0] stat_state;
  output wire [HFH_AM_EV_N*HFH_EV_CNT_W-1:0] arb_event;
  input wire [HFH_CHANNELS-1:0] req_chan_open;
  input wire rec_unsolicited;
  input wire [HFH_CH_W-1:0] sess_rd_channel;
  output wire [HFH_SESS_W-1:0] sess_rd_session;
  output wire [HFH_FX_EV_N*HFH_EV_CNT_W-1:0] arb_fx_event;
  input wire fix_hdr_valid;
  output wire fix_hdr_ready;
  input wire [HFH_KIND_W-1:0] fix_hdr_kind;
  input wire [HFH_CH_W-1:0] fix_hdr_channel;
  input wire [HFH_SESS_W-1:0] fix_hdr_session;
  input wire [HFH_SEQ_W-1:0] fix_hdr_seq;
  input wire [HFH_CNT_W-1:0] fix_hdr_count;
  input wire [HFH_PLEN_W-1:0] fix_hdr_plen;
  input wire [HFH_TS_W-1:0] fix_hdr_time;
  output wire fix_dec_valid;
  output wire [HFH_ACT_W-1:0] fix_dec_action;
  output wire [HFH_HANDLE_W-1:0] fix_dec_handle;
  output wire [HFH_CH_W-1:0] fix_dec_channel;
  output wire [HFH_SEQ_W-1:0] fix_dec_seq;
  output wire [HFH_SKIP_W-1:0] fix_dec_skip;
  output wire [HFH_CNT_W-1:0] fix_dec_count;
  output wire [HFH_PLEN_W-1:0] fix_dec_plen;
  output wire [HFH_POFF_W-1:0] fix_dec_poff;
  output wire [HFH_MOFF_W-1:0] fix_dec_moff;
  output wire [3:0] fix_dec_lenfmt;
  output wire [3:0] fix_dec_seqw;
  output wire [HFH_TS_W-1:0] fix_dec_time;
  output wire [2:0] fix_dec_flags;
  output wire fix_chk_valid;
  output wire fix_chk_bad;
  output wire [HFH_CH_W-1:0] fix_chk_channel;
  output wire [HFH_SEQ_W-1:0] fix_chk_first;
  output wire [HFH_SEQ_W-1:0] fix_chk_end;
  output wire [HFH_TS_W-1:0] fix_chk_time;
  output wire [L*H_W-1:0] arb_dec_handle;
  output wire [L-1:0] arb_dec_first;
  output wire [L*H_W-1:0] arb_dec_winner;
  output wire [H_W-1:0] fix_dec_winner;
  input wire [HFH_SOURCES-1:0] hold_hdl_valid;
  input wire [HFH_SOURCES*H_W-1:0] hold_hdl_handle;
  output wire [HFH_SOURCES-1:0] arb_res_valid;
  output wire [HFH_SOURCES-1:0] arb_res_bad;
  output wire [HFH_SOURCES*H_W-1:0] arb_res_handle;
  input wire hold_cand_valid;
  output wire hold_cand_ready;
  input wire hold_cand_release;
  input wire [HFH_CH_W-1:0] hold_cand_channel;
  input wire [H_W-1:0] hold_cand_handle;
  input wire [HFH_SEQ_W-1:0] hold_cand_seq;
  input wire [HFH_CNT_W-1:0] hold_cand_count;
  input wire [HFH_CNT_W-1:0] hold_cand_index;
  input wire hold_cand_good;
  input wire hold_cand_start;
  input wire hold_cand_recovered;
  output wire arb_grant_valid;
  output wire [HFH_ACT_W-1:0] arb_grant_action;
  output wire [H_W-1:0] arb_grant_handle;
  output wire [HFH_SEQ_W-1:0] arb_grant_seq;
  output wire [HFH_SKIP_W-1:0] arb_grant_skip;
  output wire [2:0] arb_grant_flags;
  output wire [H_W-1:0] arb_grant_winner;
  input wire [HFH_CH_W-1:0] hold_exp_channel;
  output wire [HFH_SEQ_W-1:0] arb_exp_value;
  output wire [HFH_CHANNELS-1:0] arb_wake;
  input wire [HFH_LANES-1:0] msg_admit_valid;
  input wire [HFH_LANES-1:0] msg_admit_divert;
  input wire [HFH_LANES*HFH_CNT_W-1:0] msg_admit_index;
  input wire [HFH_LANES*HFH_CH_W-1:0] msg_admit_channel;
  input wire [HFH_LANES-1:0] msg_admit_follow;
  input wire [HFH_CHANNELS-1:0] hold_chan_busy;
  input wire hold_shadow_lost_valid;
  input wire [H_W-1:0] hold_shadow_lost_handle;
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  hfh_arb #(
      .CHANNELS(2)
  ) u_arb (
      .clk(clk),
      .rst_n(rst_n & started),
      .clear(clear),
      .quiesce(quiesce),
      .rx_hdr_valid(rx_hdr_valid),
      .rx_hdr_kind(rx_hdr_kind),
      .rx_hdr_channel(rx_hdr_channel),
      .rx_hdr_session(rx_hdr_session),
      .rx_hdr_seq(rx_hdr_seq),
      .rx_hdr_count(rx_hdr_count),
      .rx_hdr_plen(rx_hdr_plen),
      .rx_hdr_poff(rx_hdr_poff),
      .rx_hdr_time(rx_hdr_time),
      .rx_hdr_tag(rx_hdr_tag),
      .rx_hdr_fec(rx_hdr_fec),
      .rx_fc_valid(rx_fc_valid),
      .rx_fc_bad(rx_fc_bad),
      .rx_fc_tag(rx_fc_tag),
      .chan_prof(chan_prof),
      .prof(prof),
      .arb_dec_valid(arb_dec_valid),
      .arb_dec_action(arb_dec_action),
      .arb_dec_channel(arb_dec_channel),
      .arb_dec_seq(arb_dec_seq),
      .arb_dec_skip(arb_dec_skip),
      .arb_dec_count(arb_dec_count),
      .arb_dec_plen(arb_dec_plen),
      .arb_dec_poff(arb_dec_poff),
      .arb_dec_moff(arb_dec_moff),
      .arb_dec_lenfmt(arb_dec_lenfmt),
      .arb_dec_seqw(arb_dec_seqw),
      .arb_dec_time(arb_dec_time),
      .arb_dec_flags(arb_dec_flags),
      .arb_dec_epoch(arb_dec_epoch),
      .arb_chk_valid(arb_chk_valid),
      .arb_chk_bad(arb_chk_bad),
      .arb_chk_channel(arb_chk_channel),
      .arb_chk_first(arb_chk_first),
      .arb_chk_end(arb_chk_end),
      .arb_chk_time(arb_chk_time),
      .msg_done_valid(msg_done_valid),
      .msg_done_channel(msg_done_channel),
      .chan_rst_valid(chan_rst_valid),
      .chan_rst_channel(chan_rst_channel),
      .chan_rst_busy(chan_rst_busy),
      .arb_chan_clear_valid(arb_chan_clear_valid),
      .arb_chan_clear_channel(arb_chan_clear_channel),
      .stat_channel(stat_channel),
      .stat_expect(stat_expect),
      .stat_state(stat_state),
      .arb_event(arb_event),
      .req_chan_open(req_chan_open),
      .rec_unsolicited(rec_unsolicited),
      .sess_rd_channel(sess_rd_channel),
      .sess_rd_session(sess_rd_session),
      .arb_fx_event(arb_fx_event),
      .fix_hdr_valid(fix_hdr_valid),
      .fix_hdr_ready(fix_hdr_ready),
      .fix_hdr_kind(fix_hdr_kind),
      .fix_hdr_channel(fix_hdr_channel),
      .fix_hdr_session(fix_hdr_session),
      .fix_hdr_seq(fix_hdr_seq),
      .fix_hdr_count(fix_hdr_count),
      .fix_hdr_plen(fix_hdr_plen),
      .fix_hdr_time(fix_hdr_time),
      .fix_dec_valid(fix_dec_valid),
      .fix_dec_action(fix_dec_action),
      .fix_dec_handle(fix_dec_handle),
      .fix_dec_channel(fix_dec_channel),
      .fix_dec_seq(fix_dec_seq),
      .fix_dec_skip(fix_dec_skip),
      .fix_dec_count(fix_dec_count),
      .fix_dec_plen(fix_dec_plen),
      .fix_dec_poff(fix_dec_poff),
      .fix_dec_moff(fix_dec_moff),
      .fix_dec_lenfmt(fix_dec_lenfmt),
      .fix_dec_seqw(fix_dec_seqw),
      .fix_dec_time(fix_dec_time),
      .fix_dec_flags(fix_dec_flags),
      .fix_chk_valid(fix_chk_valid),
      .fix_chk_bad(fix_chk_bad),
      .fix_chk_channel(fix_chk_channel),
      .fix_chk_first(fix_chk_first),
      .fix_chk_end(fix_chk_end),
      .fix_chk_time(fix_chk_time),
      .arb_dec_handle(arb_dec_handle),
      .arb_dec_first(arb_dec_first),
      .arb_dec_winner(arb_dec_winner),
      .fix_dec_winner(fix_dec_winner),
      .hold_hdl_valid(hold_hdl_valid),
      .hold_hdl_handle(hold_hdl_handle),
      .arb_res_valid(arb_res_valid),
      .arb_res_bad(arb_res_bad),
      .arb_res_handle(arb_res_handle),
      .hold_cand_valid(hold_cand_valid),
      .hold_cand_ready(hold_cand_ready),
      .hold_cand_release(hold_cand_release),
      .hold_cand_channel(hold_cand_channel),
      .hold_cand_handle(hold_cand_handle),
      .hold_cand_seq(hold_cand_seq),
      .hold_cand_count(hold_cand_count),
      .hold_cand_index(hold_cand_index),
      .hold_cand_good(hold_cand_good),
      .hold_cand_start(hold_cand_start),
      .hold_cand_recovered(hold_cand_recovered),
      .arb_grant_valid(arb_grant_valid),
      .arb_grant_action(arb_grant_action),
      .arb_grant_handle(arb_grant_handle),
      .arb_grant_seq(arb_grant_seq),
      .arb_grant_skip(arb_grant_skip),
      .arb_grant_flags(arb_grant_flags),
      .arb_grant_winner(arb_grant_winner),
      .hold_exp_channel(hold_exp_channel),
      .arb_exp_value(arb_exp_value),
      .arb_wake(arb_wake),
      .msg_admit_valid(msg_admit_valid),
      .msg_admit_divert(msg_admit_divert),
      .msg_admit_index(msg_admit_index),
      .msg_admit_channel(msg_admit_channel),
      .msg_admit_follow(msg_admit_follow),
      .hold_chan_busy(hold_chan_busy),
      .hold_shadow_lost_valid(hold_shadow_lost_valid),
      .hold_shadow_lost_handle(hold_shadow_lost_handle)
  );
endmodule
EOT
prep -flatten -top arb_start

# Admission queue words become named flops, so each is matched like any other register.
memory_map
opt_clean

# The deliver bit is read only together with the record's valid bit, directly or through
# the frame check hit. All three stay unmatched and are proved together in the partitions
# that read them. So does the inner reset, or it would be a free input that never starts
# the flops in reset.
[match arb_start]
gold-nomatch started
gold-nomatch u_arb.*rst_n
gold-nomatch *fc_hit*
gold-nomatch *rec_valid*
gold-nomatch *rec_deliver*

# One fragment per net, not per bit. Bit by bit the flattened arbiter gives about 120,000
# fragments, most of them in the prefix adders of the 30 stage 0 compares, and the
# partition step, whose table grows with their square, did not finish in 80 minutes. The
# compare nets stay matched, because a result of all 30 compares proved whole is a SAT
# problem of millions of clauses.
[collect arb_start]
join *

# The promotion count's shadow marks are one array of 1,024 flops behind a write decoder.
# Its k-induction did not finish its second step in 30 minutes, so it goes to PDR alone,
# which proved it in 2 minutes.
[strategy sat]
use sat
depth 5
noapply arb_start.u_arb.u_res.marked_q

# Partitions that k-induction cannot close go to PDR, which needs no depth.
[strategy pdr]
use sby
engine abc pdr
