GAP_TESTS := gap_skew_request gap_retry_zero gap_fec_wait gap_fec_fail gap_timeouts gap_force \
             gap_close gap_update gap_backpressure gap_many gap_clear gap_reset \
             gap_random_1 gap_random_2 gap_random_3 gap_random_reset gap_force_span \
             gap_fec_mark
TESTS += $(GAP_TESTS)

GAP_BUILD := $(BUILD)/gap
GAP_RTL   := rtl/common/hfh_fifo.v rtl/common/hfh_ram_1r1w.v $(shell cat rtl/gap/hfh_gap.f)
GAP_DV    := dv/checkers/hfh_fifo_chk.sv dv/checkers/hfh_ram_chk.sv dv/checkers/hfh_gap_chk.sv \
             dv/unit/gap/tb_gap.sv
GAP_BIN   := $(GAP_BUILD)/obj/Vtb_gap

gap_seed_gap_random_1     := 101
gap_seed_gap_random_2     := 202
gap_seed_gap_random_3     := 303
gap_seed_gap_random_reset := 404

# The build never fails make: its status is read by every test rule.
$(GAP_BUILD)/build.status: $(GAP_RTL) $(GAP_DV) dv/unit/gap/gap_tests.svh rtl/include/hfh_defs.vh \
                           rtl/include/hfh_regs.vh rtl/include/hfh_gap_defs.vh dv/unit/gap/unit.mk \
                           rtl/gap/hfh_gap.f
	@mkdir -p $(GAP_BUILD)
	@if $(VERILATOR) $(VFLAGS_SIM) -Idv/unit/gap --top-module tb_gap --timescale 1ns/1ps -Mdir $(GAP_BUILD)/obj \
	    $(GAP_RTL) $(GAP_DV) > $(GAP_BUILD)/build.log 2>&1; \
	then echo ok > $@; else echo "build failed, see $(GAP_BUILD)/build.log" > $@; fi

$(addprefix $(RES)/,$(addsuffix .res,$(GAP_TESTS))): $(RES)/%.res: $(GAP_BUILD)/build.status
	@mkdir -p $(RES)
	@if [ "$$(cat $<)" != ok ]; then echo "FAIL $$(cat $<)" > $@; \
	else echo "FAIL did not finish" > $@; \
	  timeout 300 $(GAP_BIN) +test=$* +seed=$(or $(gap_seed_$*),1) +res=$(abspath $@) $(VRUN_ARGS) \
	    > $(GAP_BUILD)/$*.log 2>&1; rc=$$?; \
	  if [ $$rc -ne 0 ]; then echo "FAIL exit code $$rc, see $(GAP_BUILD)/$*.log" > $@; fi; \
	fi; head -1 $@ | sed 's/^/$*: /'
