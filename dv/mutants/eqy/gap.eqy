[gold]
read_verilog -Igold gold/hfh_fifo.v gold/hfh_ram_1r1w.v gold/hfh_gap_pick.v gold/hfh_gap_port.v gold/hfh_gap_event.v gold/hfh_gap_scan.v gold/hfh_gap_delay.v gold/hfh_gap_force.v gold/hfh_gap.v
prep -flatten -top hfh_gap

[gate]
read_verilog -Igate gate/hfh_fifo.v gate/hfh_ram_1r1w.v gate/hfh_gap_pick.v gate/hfh_gap_port.v gate/hfh_gap_event.v gate/hfh_gap_scan.v gate/hfh_gap_delay.v gate/hfh_gap_force.v gate/hfh_gap.v
prep -flatten -top hfh_gap

# The mutated register stays unmatched, so it is proved inside the partition that reads it.
[match hfh_gap]
gold-nomatch u_scan.gap_expired_s2

[strategy sat]
use sat
depth 10
