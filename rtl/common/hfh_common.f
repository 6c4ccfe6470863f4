rtl/common/hfh_rst_sync.v
rtl/common/hfh_fifo.v
rtl/common/hfh_skid.v
rtl/common/hfh_ram_sp.v
rtl/common/hfh_ram_1r1w.v
rtl/common/hfh_gf_mul.v
rtl/common/hfh_gf_inv.v
rtl/common/hfh_gf_pow.v
rtl/common/hfh_gf_log.v
rtl/common/hfh_crc32_64.v
rtl/common/hfh_crc16_ccitt_8.v
rtl/common/hfh_onehot.v
