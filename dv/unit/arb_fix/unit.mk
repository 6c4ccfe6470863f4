ARB_FIX_TESTS := arb_fix_in_order arb_fix_duplicate arb_fix_beyond arb_fix_ready arb_fix_race \
                 arb_fix_chan_reset arb_fix_quiesce arb_fix_reset arb_fix_random_1 arb_fix_random_2 arb_fix_random_3
TESTS += $(ARB_FIX_TESTS)

# The rebuilt-packet tests run on the arbiter testbench and its reference model, with this
# unit's test list compiled in.
ARB_FIX_BUILD := $(BUILD)/arb_fix
ARB_FIX_DIR   := dv/unit/arb_fix
ARB_FIX_RTL   := rtl/common/hfh_onehot.v $(sort $(wildcard rtl/arb/hfh_arb*.v))
ARB_FIX_DV    := dv/unit/arb/arb_ref_pkg.sv dv/checkers/hfh_arb_chk.sv dv/unit/arb/tb_arb.sv
ARB_FIX_BIN   := $(ARB_FIX_BUILD)/obj/Vtb_arb

arb_fix_seed_arb_fix_random_1 := 101
arb_fix_seed_arb_fix_random_2 := 202
arb_fix_seed_arb_fix_random_3 := 303

# A failed build leaves a status line that every test of the unit reports as FAIL.
$(ARB_FIX_BUILD)/build.status: $(ARB_FIX_RTL) $(ARB_FIX_DV) $(ARB_FIX_DIR)/arb_fix_tests.svh \
    rtl/include/hfh_defs.vh rtl/include/hfh_arb_defs.vh $(ARB_FIX_DIR)/unit.mk
	@mkdir -p $(ARB_FIX_BUILD)
	@if $(VERILATOR) $(VFLAGS_SIM) -CFLAGS -O0 -DARB_FIX_TESTS -I$(ARB_FIX_DIR) -Idv/unit/arb \
	    --top-module tb_arb --timescale 1ns/1ps -j 2 -Mdir $(ARB_FIX_BUILD)/obj \
	    $(ARB_FIX_RTL) $(ARB_FIX_DV) > $(ARB_FIX_BUILD)/build.log 2>&1; \
	then echo ok > $@; else echo "build failed, see $(ARB_FIX_BUILD)/build.log" > $@; fi

$(addprefix $(RES)/,$(addsuffix .res,$(ARB_FIX_TESTS))): $(RES)/%.res: $(ARB_FIX_BUILD)/build.status
	@mkdir -p $(RES)
	@if [ "$$(cat $<)" != ok ]; then echo "FAIL $$(cat $<)" > $@; \
	else echo "FAIL did not finish" > $@; \
	  timeout 300 $(ARB_FIX_BIN) +test=$* +seed=$(or $(arb_fix_seed_$*),1) +res=$(abspath $@) \
	    $(VRUN_ARGS) > $(ARB_FIX_BUILD)/$*.log 2>&1; rc=$$?; \
	  if [ $$rc -ne 0 ]; then echo "FAIL exit code $$rc, see $(ARB_FIX_BUILD)/$*.log" > $@; fi; \
	fi; head -1 $@ | sed 's/^/$*: /'
