[gold]
read_verilog -Igold gold/hfh_fifo.v gold/hfh_ram_1r1w.v gold/hfh_msg_inq.v gold/hfh_msg_lbuf.v gold/hfh_onehot.v gold/hfh_msg_decq.v gold/hfh_msg_window.v gold/hfh_msg_done.v gold/hfh_msg_split.v gold/hfh_msg_lane.v
prep -flatten -top hfh_msg_lane

[gate]
read_verilog -Igate gate/hfh_fifo.v gate/hfh_ram_1r1w.v gate/hfh_msg_inq.v gate/hfh_msg_lbuf.v gate/hfh_onehot.v gate/hfh_msg_decq.v gate/hfh_msg_window.v gate/hfh_msg_done.v gate/hfh_msg_split.v gate/hfh_msg_lane.v
prep -flatten -top hfh_msg_lane

# The mutated register stays unmatched, so it is proved inside the partition that reads it,
# together with the context valid bit that gates every read.
[match hfh_msg_lane]
gold-nomatch u_split.direct_q

[strategy sat]
use sat
depth 10
