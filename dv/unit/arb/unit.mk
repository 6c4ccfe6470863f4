ARB_TESTS := arb_decide arb_same_cycle arb_check_meet arb_partial_cancel arb_session_lag \
             arb_corrupt arb_wrap arb_heartbeat arb_chan_reset arb_quiesce arb_rec_filter \
             arb_cand_offer arb_range_release arb_cand_open_check arb_divert arb_fix_alternate \
             arb_session_hold arb_heartbeat_hold arb_no_handle arb_lane_limit \
             arb_divert_follow arb_follow_cancel arb_divert_ignored arb_divert_reset arb_divert_busy \
             arb_divert_heartbeat arb_divert_gap arb_release_divert arb_shadow_count arb_session_read \
             arb_promote arb_first_shadow arb_beat_span arb_promote_next arb_promote_stale arb_beat_lane arb_first_held arb_beat_beyond \
             arb_lost_first arb_lost_promoted arb_lost_two arb_lost_meet arb_lost_ordinary arb_lost_untracked \
             arb_lost_untracked_two arb_promote_session_shadow arb_promote_session_held \
             arb_promote_session_divert arb_promote_offered arb_lost_offered \
             arb_random_1 arb_random_2 arb_random_3 arb_random_reset arb_random_skew arb_random_lost
TESTS += $(ARB_TESTS)

ARB_BUILD := $(BUILD)/arb
ARB_RTL   := rtl/common/hfh_onehot.v $(sort $(wildcard rtl/arb/hfh_arb*.v))
ARB_DV    := dv/unit/arb/arb_ref_pkg.sv dv/checkers/hfh_arb_chk.sv dv/checkers/hfh_arb_prop_chk.sv \
             dv/unit/arb/tb_arb.sv
ARB_BIN   := $(ARB_BUILD)/obj/Vtb_arb

arb_seed_arb_random_1     := 11
arb_seed_arb_random_2     := 22
arb_seed_arb_random_3     := 33
arb_seed_arb_random_reset := 44
arb_seed_arb_random_skew  := 55
arb_seed_arb_random_lost  := 66

# The build never fails make: its status is read by every test rule. The testbench's
# generated C++ is large and takes minutes at -O1, so it is compiled at -O0.
$(ARB_BUILD)/build.status: $(ARB_RTL) $(ARB_DV) dv/unit/arb/arb_tests.svh rtl/include/hfh_defs.vh rtl/include/hfh_arb_defs.vh \
    dv/unit/arb/unit.mk
	@mkdir -p $(ARB_BUILD)
	@if $(VERILATOR) $(VFLAGS_SIM) -CFLAGS -O0 -Idv/unit/arb --top-module tb_arb --timescale 1ns/1ps \
	    -j 2 -Mdir $(ARB_BUILD)/obj \
	    $(ARB_RTL) $(ARB_DV) > $(ARB_BUILD)/build.log 2>&1; \
	then echo ok > $@; else echo "build failed, see $(ARB_BUILD)/build.log" > $@; fi

$(addprefix $(RES)/,$(addsuffix .res,$(ARB_TESTS))): $(RES)/%.res: $(ARB_BUILD)/build.status
	@mkdir -p $(RES)
	@if [ "$$(cat $<)" != ok ]; then echo "FAIL $$(cat $<)" > $@; \
	else echo "FAIL did not finish" > $@; \
	  timeout 600 $(ARB_BIN) +test=$* +seed=$(or $(arb_seed_$*),1) +res=$(abspath $@) $(VRUN_ARGS) \
	    > $(ARB_BUILD)/$*.log 2>&1; rc=$$?; \
	  if [ $$rc -ne 0 ]; then echo "FAIL exit code $$rc, see $(ARB_BUILD)/$*.log" > $@; fi; \
	fi; head -1 $@ | sed 's/^/$*: /'
