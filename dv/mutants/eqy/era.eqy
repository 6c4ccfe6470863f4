[gold]
read_verilog -Igold gold/hfh_gf_mul.v gold/hfh_gf_pow.v gold/hfh_gf_inv.v gold/hfh_gf_log.v gold/hfh_era_find_first.v gold/hfh_era_weights.v gold/hfh_era.v
prep -flatten -top hfh_era

[gate]
read_verilog -Igate gate/hfh_gf_mul.v gate/hfh_gf_pow.v gate/hfh_gf_inv.v gate/hfh_gf_log.v gate/hfh_era_find_first.v gate/hfh_era_weights.v gate/hfh_era.v
prep -flatten -top hfh_era

# The mutated register stays unmatched, so it is proved inside the partition that reads it.
[match hfh_era]
gold-nomatch l1_last_q

[strategy sat]
use sat
depth 10
