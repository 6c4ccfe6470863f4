[options]
mode bmc
depth 16

[engines]
abc bmc3

[script]
plugin -i slang
read_slang -DFORMAL -I. --top fv_top hfh_arb_cmp.v hfh_arb_fields.v hfh_arb_forward.v hfh_arb_decide_hdr.v hfh_arb_decide.v hfh_arb_rec.v hfh_arb_wb.v hfh_arb_state.v hfh_arb_out.v hfh_arb_res.v hfh_arb_admit.v hfh_arb_epoch.v hfh_arb_stage1.v hfh_arb.v hfh_arb_chk.sv fv_top.sv
prep -top fv_top
# abc takes no x or z bits, so every undefined value becomes a free input here, after
# techmap has made the ones of out-of-range selects.
flatten
opt -full
techmap
opt -fast
setundef -undriven -anyseq
setundef -anyseq
opt_clean

[files]
fv_top.sv
../../rtl/include/hfh_defs.vh
../../rtl/arb/hfh_arb_cmp.v
../../rtl/arb/hfh_arb_fields.v
../../rtl/arb/hfh_arb_forward.v
../../rtl/arb/hfh_arb_decide_hdr.v
../../rtl/arb/hfh_arb_decide.v
../../rtl/arb/hfh_arb_rec.v
../../rtl/arb/hfh_arb_wb.v
../../rtl/arb/hfh_arb_state.v
../../rtl/arb/hfh_arb_out.v
../../rtl/arb/hfh_arb_res.v
../../rtl/arb/hfh_arb_admit.v
../../rtl/arb/hfh_arb_epoch.v
../../rtl/arb/hfh_arb_stage1.v
../../rtl/arb/hfh_arb.v
../../dv/checkers/hfh_arb_chk.sv
