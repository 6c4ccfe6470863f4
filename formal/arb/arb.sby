[tasks]
bmc
cover
prove
all

[options]
bmc: mode bmc
bmc: vcd off
cover: mode cover
prove: mode prove
# Wall-clock limit. abc pdr gives each output a time slice and retries it in the next
# pass, so on a shared core the one slow assertion needs several times its few minutes.
prove: timeout 2700
all: mode prove
all: timeout 3600
depth 16

[engines]
bmc: abc bmc3 -a -x
cover: smtbmc yices
prove: abc --keep-going pdr
all: abc --keep-going pdr

[script]
plugin -i slang
bmc: read_slang -DFORMAL -DHFH_COVER_AS_ASSERT -I. --top fv_top hfh_onehot.v hfh_arb_cmp.v hfh_arb_fields.v hfh_arb_forward.v hfh_arb_decide_hdr.v hfh_arb_decide.v hfh_arb_rec.v hfh_arb_wb.v hfh_arb_table.v hfh_arb_state.v hfh_arb_out.v hfh_arb_res.v hfh_arb_admit.v hfh_arb_epoch.v hfh_arb_stage1.v hfh_arb.v hfh_arb_chk.sv hfh_arb_prop_chk.sv fv_top.sv
~bmc: read_slang -DFORMAL -I. --top fv_top hfh_onehot.v hfh_arb_cmp.v hfh_arb_fields.v hfh_arb_forward.v hfh_arb_decide_hdr.v hfh_arb_decide.v hfh_arb_rec.v hfh_arb_wb.v hfh_arb_table.v hfh_arb_state.v hfh_arb_out.v hfh_arb_res.v hfh_arb_admit.v hfh_arb_epoch.v hfh_arb_stage1.v hfh_arb.v hfh_arb_chk.sv hfh_arb_prop_chk.sv fv_top.sv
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
# Assertions that abc pdr proves unbounded, found by the all task. The prove task checks
# only these, and the bmc task takes them as assumptions and checks the other assertions
# and the covers to its depth.
select -set unbounded c:*.a_cand_hold c:*.a_divert_alone c:*.a_event_after_clear c:*.a_fix_chk c:*.a_fx_after_clear c:*.a_grant_latency c:*.a_release_divert c:*.a_reset_clear_pulse c:*.a_follow_divert c:*g_lane?0?.a_done_known_packet c:*g_lane?[234]?.a_follow_order c:*.a_chk_before_next_direct c:*g_line?1?.a_chk_after_direct c:*.a_dec_latency c:*.a_one_lane_cycle c:*.a_one_pending c:*g_other?[23]?.g_ne.a_one_lane c:*g_hold_lane?[234]?.g_ne.a_one_lane_hold c:*g_line?[23]?.a_dec_count c:*g_release_lane?[23]?.a_release_lane c:*.a_handle_ready c:*.a_res_before_next_kept c:*.a_res_after_decision c:*.a_env_reset_idle c:*.a_env_check_open c:*.a_env_data_count c:*.a_env_header_after_check
prove: chformal -assert -remove t:$check @unbounded %d
bmc: chformal -assert2assume @unbounded
# The harness may give a freed handle to another packet and offer it sooner than hold can,
# so the offer-once rule of the bound checker is an assumption here. Simulation asserts it
# against the real hold unit.
bmc: chformal -assert2assume c:*.a_env_offer_once
select -clear

[files]
fv_top.sv
../../rtl/include/hfh_defs.vh
../../rtl/include/hfh_arb_defs.vh
../../rtl/common/hfh_onehot.v
../../rtl/arb/hfh_arb_cmp.v
../../rtl/arb/hfh_arb_fields.v
../../rtl/arb/hfh_arb_forward.v
../../rtl/arb/hfh_arb_decide_hdr.v
../../rtl/arb/hfh_arb_decide.v
../../rtl/arb/hfh_arb_rec.v
../../rtl/arb/hfh_arb_wb.v
../../rtl/arb/hfh_arb_table.v
../../rtl/arb/hfh_arb_state.v
../../rtl/arb/hfh_arb_out.v
../../rtl/arb/hfh_arb_res.v
../../rtl/arb/hfh_arb_admit.v
../../rtl/arb/hfh_arb_epoch.v
../../rtl/arb/hfh_arb_stage1.v
../../rtl/arb/hfh_arb.v
../../dv/checkers/hfh_arb_chk.sv
../../dv/checkers/hfh_arb_prop_chk.sv
