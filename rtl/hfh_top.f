-f rtl/common/hfh_common.f
+incdir+rtl/include
rtl/rx/hfh_rx_parse.v
rtl/rx/hfh_rx_lookup.v
rtl/rx/hfh_rx_fields.v
rtl/rx/hfh_rx_fec.v
rtl/rx/hfh_rx.v
-f rtl/fec/hfh_fec.f
rtl/arb/hfh_arb_cmp.v
rtl/arb/hfh_arb_fields.v
rtl/arb/hfh_arb_forward.v
rtl/arb/hfh_arb_decide.v
rtl/arb/hfh_arb_state.v
rtl/arb/hfh_arb_out.v
rtl/arb/hfh_arb_res.v
rtl/arb/hfh_arb_admit.v
rtl/arb/hfh_arb.v
rtl/msg/hfh_msg_inq.v
rtl/msg/hfh_msg_decq.v
rtl/msg/hfh_msg_window.v
rtl/msg/hfh_msg_done.v
rtl/msg/hfh_msg_lbuf.v
rtl/msg/hfh_msg_lane.v
rtl/msg/hfh_msg_flags.v
rtl/msg/hfh_msg_sched.v
rtl/msg/hfh_msg.v
-f rtl/hold/hfh_hold_store.f
rtl/hold/hfh_hold_handles.v
rtl/hold/hfh_hold_slots.v
rtl/hold/hfh_hold_shadow.v
rtl/hold/hfh_hold_update.v
rtl/hold/hfh_hold_chan.v
rtl/hold/hfh_hold_offer.v
rtl/hold/hfh_hold_release.v
rtl/hold/hfh_hold_busy.v
rtl/hold/hfh_hold_session.v
rtl/hold/hfh_hold.v
rtl/csr/hfh_csr_counters.v
rtl/csr/hfh_csr_settings.v
rtl/csr/hfh_csr_stale.v
rtl/csr/hfh_csr.v
rtl/gap/hfh_gap_pick.v
rtl/gap/hfh_gap_port.v
rtl/gap/hfh_gap.v
rtl/req/hfh_req_table.v
rtl/req/hfh_req.v
rtl/top/hfh_top.v
