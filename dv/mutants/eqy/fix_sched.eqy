[gold]
# The weight store is the same RAM wrapper in both designs, so it is read as a box and its
# outputs are shared cut points.
verilog_defaults -add -Igold
read_verilog -lib gold/hfh_ram_1r1w.v
read_verilog gold/hfh_fifo.v gold/hfh_fix_count.v gold/hfh_fix_ahead.v gold/hfh_fix_load.v gold/hfh_fix_flight.v gold/hfh_fix_sched.v

[gate]
verilog_defaults -add -Igate
read_verilog -lib gate/hfh_ram_1r1w.v
read_verilog gate/hfh_fifo.v gate/hfh_fix_count.v gate/hfh_fix_ahead.v gate/hfh_fix_load.v gate/hfh_fix_flight.v gate/hfh_fix_sched.v

# The proof starts from reset, because the read-ahead state is related to the generation bits
# only in states that reset can reach. The wrapper holds reset in the first cycle, and its
# reset_done bit stays unmatched so that every partition keeps it.
[script]
read_verilog -sv <<EOT
module fix_start (
    clk,
    rst_n,
    clear,
    arb_chan_clear_valid,
    arb_chan_clear_channel,
    syn_job_valid,
    syn_job_slot,
    syn_job_data,
    syn_fix_skip,
    fix_slot_done_valid,
    fix_slot_done_slot,
    era_fix_wgt_valid,
    era_fix_wgt_slot,
    era_fix_wgt_pos,
    era_fix_wgt_data,
    era_fix_done_valid,
    era_fix_done_slot,
    kes_fix_done_valid,
    kes_fix_done_slot,
    fix_syn_rd_valid,
    fix_syn_rd_slot,
    fix_syn_rd_word,
    sus_rd_valid,
    sus_rd_ready,
    sus_rd_row,
    sus_rd_word,
    sus_rsp_valid,
    sus_rsp_data,
    iss_valid,
    iss_slot,
    iss_pos,
    iss_word,
    iss_buf,
    iss_wgt,
    iss_sus_en,
    iss_sus_bytes,
    iss_pair_en,
    iss_pair_ok,
    rec_push_valid,
    rec_push_slot,
    rec_push_buf,
    buf_free_valid,
    buf_free_slot,
    buf_free_buf,
    slot_job_valid,
    slot_abandon,
    slot_slow,
    slot_channel,
    miss_valid,
    miss_channel,
    fix_kes_abandon_valid,
    fix_kes_abandon_slot
);
  `include "hfh_defs.vh"
  `include "hfh_fec_defs.vh"
  localparam SLOTS = HFH_SLOTS;
  localparam POSITIONS = HFH_FEC_POSITIONS;
  localparam POS_W = HFH_FEC_POS_W;
  localparam WORD_W = HFH_SYN_WORD_IDX_W;
  localparam SUS_W = HFH_HOLD_WORD_W;
  localparam WGT_W = HFH_FEC_WGT_W;
  localparam TERMS = HFH_SYN_PER_COL;
  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire arb_chan_clear_valid;
  input wire [HFH_CH_W-1:0] arb_chan_clear_channel;
  input wire syn_job_valid;
  input wire [HFH_SLOT_W-1:0] syn_job_slot;
  input wire [HFH_FEC_JOB_W-1:0] syn_job_data;
  input wire [SLOTS*POSITIONS-1:0] syn_fix_skip;
  output wire fix_slot_done_valid;
  output wire [HFH_SLOT_W-1:0] fix_slot_done_slot;
  input wire era_fix_wgt_valid;
  input wire [HFH_SLOT_W-1:0] era_fix_wgt_slot;
  input wire [POS_W-1:0] era_fix_wgt_pos;
  input wire [WGT_W-1:0] era_fix_wgt_data;
  input wire era_fix_done_valid;
  input wire [HFH_SLOT_W-1:0] era_fix_done_slot;
  input wire kes_fix_done_valid;
  input wire [HFH_SLOT_W-1:0] kes_fix_done_slot;
  output wire fix_syn_rd_valid;
  output wire [HFH_SLOT_W-1:0] fix_syn_rd_slot;
  output wire [WORD_W-1:0] fix_syn_rd_word;
  output wire sus_rd_valid;
  input wire sus_rd_ready;
  output wire [HFH_SUS_ROW_W-1:0] sus_rd_row;
  output wire [HFH_SUS_WORD_IDX_W-1:0] sus_rd_word;
  input wire sus_rsp_valid;
  input wire [SUS_W-1:0] sus_rsp_data;
  output wire iss_valid;
  output wire [HFH_SLOT_W-1:0] iss_slot;
  output wire [POS_W-1:0] iss_pos;
  output wire [WORD_W-1:0] iss_word;
  output wire iss_buf;
  output wire [WGT_W-1:0] iss_wgt;
  output wire iss_sus_en;
  output wire [HFH_DATA_W-1:0] iss_sus_bytes;
  output wire iss_pair_en;
  output wire [TERMS-2:0] iss_pair_ok;
  input wire rec_push_valid;
  input wire [HFH_SLOT_W-1:0] rec_push_slot;
  input wire rec_push_buf;
  input wire buf_free_valid;
  input wire [HFH_SLOT_W-1:0] buf_free_slot;
  input wire buf_free_buf;
  output wire [SLOTS-1:0] slot_job_valid;
  output wire [SLOTS-1:0] slot_abandon;
  output wire [SLOTS-1:0] slot_slow;
  output wire [SLOTS*HFH_CH_W-1:0] slot_channel;
  output wire miss_valid;
  output wire [HFH_CH_W-1:0] miss_channel;
  output wire fix_kes_abandon_valid;
  output wire [HFH_SLOT_W-1:0] fix_kes_abandon_slot;
  reg reset_done = 1'b0;
  always @(posedge clk) reset_done <= 1'b1;
  hfh_fix_sched u_sched (
      .clk(clk),
      .rst_n(rst_n & reset_done),
      .clear(clear),
      .arb_chan_clear_valid(arb_chan_clear_valid),
      .arb_chan_clear_channel(arb_chan_clear_channel),
      .syn_job_valid(syn_job_valid),
      .syn_job_slot(syn_job_slot),
      .syn_job_data(syn_job_data),
      .syn_fix_skip(syn_fix_skip),
      .fix_slot_done_valid(fix_slot_done_valid),
      .fix_slot_done_slot(fix_slot_done_slot),
      .era_fix_wgt_valid(era_fix_wgt_valid),
      .era_fix_wgt_slot(era_fix_wgt_slot),
      .era_fix_wgt_pos(era_fix_wgt_pos),
      .era_fix_wgt_data(era_fix_wgt_data),
      .era_fix_done_valid(era_fix_done_valid),
      .era_fix_done_slot(era_fix_done_slot),
      .kes_fix_done_valid(kes_fix_done_valid),
      .kes_fix_done_slot(kes_fix_done_slot),
      .fix_syn_rd_valid(fix_syn_rd_valid),
      .fix_syn_rd_slot(fix_syn_rd_slot),
      .fix_syn_rd_word(fix_syn_rd_word),
      .sus_rd_valid(sus_rd_valid),
      .sus_rd_ready(sus_rd_ready),
      .sus_rd_row(sus_rd_row),
      .sus_rd_word(sus_rd_word),
      .sus_rsp_valid(sus_rsp_valid),
      .sus_rsp_data(sus_rsp_data),
      .iss_valid(iss_valid),
      .iss_slot(iss_slot),
      .iss_pos(iss_pos),
      .iss_word(iss_word),
      .iss_buf(iss_buf),
      .iss_wgt(iss_wgt),
      .iss_sus_en(iss_sus_en),
      .iss_sus_bytes(iss_sus_bytes),
      .iss_pair_en(iss_pair_en),
      .iss_pair_ok(iss_pair_ok),
      .rec_push_valid(rec_push_valid),
      .rec_push_slot(rec_push_slot),
      .rec_push_buf(rec_push_buf),
      .buf_free_valid(buf_free_valid),
      .buf_free_slot(buf_free_slot),
      .buf_free_buf(buf_free_buf),
      .slot_job_valid(slot_job_valid),
      .slot_abandon(slot_abandon),
      .slot_slow(slot_slow),
      .slot_channel(slot_channel),
      .miss_valid(miss_valid),
      .miss_channel(miss_channel),
      .fix_kes_abandon_valid(fix_kes_abandon_valid),
      .fix_kes_abandon_slot(fix_kes_abandon_slot)
  );
endmodule
EOT
prep -flatten -top fix_start

# The generation bits differ between the designs, and the read-ahead's active bit, slot and
# generation are what relates them, so all of them stay unmatched and are proved together
# in the partitions that read them. So does the inner reset, or it would be a free input
# that never starts the flops in reset. The bypass and target terms stay unmatched too.
[match fix_start]
gold-nomatch reset_done
gold-nomatch u_sched*rst_n
gold-nomatch u_sched.pos_gen
gold-nomatch u_sched.ahead_slot
gold-nomatch u_sched.ahead_target
gold-nomatch u_sched.cand_*
gold-nomatch u_sched.bypass*
gold-nomatch u_sched.u_ahead.gen
gold-nomatch u_sched.u_ahead.target_*
gold-nomatch u_sched.u_ahead.start
gold-nomatch u_sched.u_ahead.active
gold-nomatch u_sched.u_ahead.ahead_slot

# The flush partition needs the position valid bits as state and the start terms that read
# them, because a slot starts a position only while its valid bit is low. As cut points they
# would be free inputs, and a start could then toggle the generation of a position in
# progress. The start terms feed the weight store box, so they stay matched, and their gold
# logic is added to the flush partition instead.
[partition fix_start]
amend u_sched.pos_valid u_sched.u_ahead.flush
amend u_sched.start_valid u_sched.u_ahead.flush
amend u_sched.start_slot u_sched.u_ahead.flush
amend u_sched.u_load.start_valid u_sched.u_ahead.flush
amend u_sched.u_load.start_slot u_sched.u_ahead.flush

[strategy sat]
use sat
depth 10

# Partitions that k-induction cannot close go to PDR, which needs no depth. The flush
# partition goes there directly. Its invariant is that an active read-ahead whose slot
# still has its position valid holds the generation of that slot.
[strategy pdr]
use sby
engine abc pdr
pin fix_start.u_sched.u_ahead.flush
