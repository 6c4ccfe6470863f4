-f rtl/common/hfh_common.f
+incdir+rtl/include
rtl/rx/hfh_rx_parse.v
rtl/rx/hfh_rx_lookup.v
rtl/rx/hfh_rx_fields.v
rtl/rx/hfh_rx_fec.v
rtl/rx/hfh_rx.v
rtl/arb/hfh_arb_cmp.v
rtl/arb/hfh_arb_decide.v
rtl/arb/hfh_arb_state.v
rtl/arb/hfh_arb.v
rtl/msg/hfh_msg_inq.v
rtl/msg/hfh_msg_lbuf.v
rtl/msg/hfh_msg_lane.v
rtl/msg/hfh_msg_flags.v
rtl/msg/hfh_msg_sched.v
rtl/msg/hfh_msg.v
rtl/csr/hfh_csr_counters.v
rtl/csr/hfh_csr.v
rtl/top/hfh_top.v
