rtl/csr/hfh_csr_counters.v
rtl/csr/hfh_csr_settings.v
rtl/csr/hfh_csr_stale.v
rtl/csr/hfh_csr_tables.v
rtl/csr/hfh_csr_time.v
rtl/csr/hfh_csr.v
