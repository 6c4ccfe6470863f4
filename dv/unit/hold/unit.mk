HOLD_TESTS := hold_gap_release hold_fill hold_bad_held hold_open_check hold_five_ranges \
              hold_shadow_promote hold_shadow_good_early hold_divert hold_chan_reset hold_clear \
              hold_random_1 hold_random_2 hold_shadow_head hold_span hold_shadow_full \
              hold_chan_reset_open hold_reset hold_session_switch hold_session_fail \
              hold_rank_order hold_follow hold_session_many hold_session_third hold_store_drop \
              hold_random_follow hold_open_check_grant hold_admit_queue hold_admit_lines \
              hold_admit_random hold_admit_random_8 hold_span_force_1 hold_span_force_2 \
              hold_span_force_8 hold_span_random hold_first_promote hold_beat_copy \
              hold_fifth_park hold_fifth_wait hold_session_wake hold_offer_wake hold_shadow_offer_leak \
              hold_shadow_lost hold_promote_wake hold_promote_wake_stall hold_promote_fifth \
              hold_first_held_wake hold_park_runs
TESTS += $(HOLD_TESTS)

HOLD_BUILD := $(BUILD)/hold
HOLD_RTL   := rtl/common/hfh_fifo.v rtl/common/hfh_skid.v rtl/common/hfh_ram_1r1w.v \
              rtl/common/hfh_ram_sp.v $(shell cat rtl/hold/hfh_hold_store.f) \
              $(shell cat rtl/hold/hfh_hold.f)
HOLD_DV    := dv/checkers/hfh_axis_chk.sv dv/checkers/hfh_fifo_chk.sv dv/checkers/hfh_ram_chk.sv \
              dv/checkers/hfh_hold_store_chk.sv dv/checkers/hfh_hold_chk.sv dv/unit/hold/tb_hold.sv
HOLD_BIN   := $(HOLD_BUILD)/obj/Vtb_hold

hold_seed_hold_random_1 := 11
hold_seed_hold_random_2 := 22
hold_seed_hold_random_follow := 33
hold_seed_hold_admit_random := 44
hold_seed_hold_admit_random_8 := 8
hold_seed_hold_span_random := 55

# The build never fails make: its status is read by every test rule.
$(HOLD_BUILD)/build.status: $(HOLD_RTL) $(HOLD_DV) dv/unit/hold/hold_tests.svh rtl/include/hfh_defs.vh rtl/include/hfh_hold_defs.vh \
                            dv/unit/hold/unit.mk rtl/hold/hfh_hold.f rtl/hold/hfh_hold_store.f
	@mkdir -p $(HOLD_BUILD)
	@if $(VERILATOR) $(VFLAGS_SIM) -Idv/unit/hold --top-module tb_hold --timescale 1ns/1ps \
	    -Mdir $(HOLD_BUILD)/obj $(HOLD_RTL) $(HOLD_DV) > $(HOLD_BUILD)/build.log 2>&1; \
	then echo ok > $@; else echo "build failed, see $(HOLD_BUILD)/build.log" > $@; fi

$(addprefix $(RES)/,$(addsuffix .res,$(HOLD_TESTS))): $(RES)/%.res: $(HOLD_BUILD)/build.status
	@mkdir -p $(RES)
	@if [ "$$(cat $<)" != ok ]; then echo "FAIL $$(cat $<)" > $@; \
	else echo "FAIL did not finish" > $@; \
	  timeout 300 $(HOLD_BIN) +test=$* +seed=$(or $(hold_seed_$*),1) +res=$(abspath $@) $(VRUN_ARGS) \
	    > $(HOLD_BUILD)/$*.log 2>&1; rc=$$?; \
	  if [ $$rc -ne 0 ]; then echo "FAIL exit code $$rc, see $(HOLD_BUILD)/$*.log" > $@; fi; \
	fi; head -1 $@ | sed 's/^/$*: /'
