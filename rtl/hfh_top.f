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
rtl/arb/hfh_arb_decide_hdr.v
rtl/arb/hfh_arb_decide.v
rtl/arb/hfh_arb_rec.v
rtl/arb/hfh_arb_wb.v
rtl/arb/hfh_arb_table.v
rtl/arb/hfh_arb_state.v
rtl/arb/hfh_arb_out.v
rtl/arb/hfh_arb_res.v
rtl/arb/hfh_arb_admit.v
rtl/arb/hfh_arb_epoch.v
rtl/arb/hfh_arb_stage1.v
rtl/arb/hfh_arb.v
-f rtl/msg/hfh_msg.f
-f rtl/hold/hfh_hold_store.f
-f rtl/hold/hfh_hold.f
-f rtl/csr/hfh_csr.f
-f rtl/gap/hfh_gap.f
rtl/req/hfh_req_table.v
rtl/req/hfh_req.v
rtl/top/hfh_top.v
