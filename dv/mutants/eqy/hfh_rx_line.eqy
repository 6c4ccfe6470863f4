[gold]
read_verilog -Igold gold/hfh_crc16_ccitt_8.v gold/hfh_rx_parse.v gold/hfh_rx_lookup.v gold/hfh_rx_fields.v gold/hfh_rx_fec.v gold/hfh_rx.v
chparam -set RADIO 0 hfh_rx
prep -flatten -top hfh_rx

[gate]
read_verilog -Igate gate/hfh_crc16_ccitt_8.v gate/hfh_rx_parse.v gate/hfh_rx_lookup.v gate/hfh_rx_fields.v gate/hfh_rx_fec.v gate/hfh_rx.v
chparam -set RADIO 0 hfh_rx
prep -flatten -top hfh_rx

# The mutated constants stay unmatched. So do the radio-only selects between them and
# the outputs, because a matched net is a free input to the partitions it drives.
[match hfh_rx]
gold-nomatch fec_k
gold-nomatch fec_count
gold-nomatch fec_done
gold-nomatch fec_stop
gold-nomatch kind
gold-nomatch parity_fields

[strategy sat]
use sat
depth 10
