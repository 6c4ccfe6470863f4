rtl/hold/hfh_hold_store_gather.v
rtl/hold/hfh_hold_store_pages.v
rtl/hold/hfh_hold_store_sus.v
rtl/hold/hfh_hold_store_read.v
rtl/hold/hfh_hold_store_port.v
rtl/hold/hfh_hold_store.v
