[gold]
# The weight store is the same RAM wrapper in both designs, so it is read as a box and its
# outputs are shared cut points.
read_verilog -lib -Igold gold/hfh_ram_1r1w.v
read_verilog -Igold gold/hfh_fifo.v gold/hfh_fix_count.v gold/hfh_fix_ahead.v gold/hfh_fix_sched.v
prep -flatten -top hfh_fix_sched

[gate]
read_verilog -lib -Igate gate/hfh_ram_1r1w.v
read_verilog -Igate gate/hfh_fifo.v gate/hfh_fix_count.v gate/hfh_fix_ahead.v gate/hfh_fix_sched.v
prep -flatten -top hfh_fix_sched

# The generation bits and the target generation differ between the designs, so they stay
# unmatched and are proved inside the partition of the read-ahead flush that reads them.
[match hfh_fix_sched]
gold-nomatch pos_gen
gold-nomatch u_ahead.gen
gold-nomatch u_ahead.target_gen

[strategy sat]
use sat
depth 10

# The flush partition needs the invariant that an active read-ahead's generation equals its
# slot's, which plain equivalence induction does not find, so it gets k-induction.
[strategy sby]
use sby
depth 6
engine smtbmc yices
