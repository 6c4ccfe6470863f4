# CORRECTION DATAPATH TESTS

FIX_TESTS   := fix_fast fix_fast_four fix_crc_fail fix_slow fix_slow_fail fix_slow_zero \
               fix_preempt fix_skip fix_extra_weights fix_chan_clear fix_clear fix_random \
               fix_slot_reuse fix_slot_reuse_abandon fix_slot_reuse_queued fix_slot_reuse_slow \
               fix_sus_preempt
FIX_BUILD   := $(BUILD)/fix
FIX_DIR     := dv/unit/fix
FIX_SRC     := $(shell cat rtl/common/hfh_common.f) rtl/rx/hfh_rx_fields.v \
               $(sort $(wildcard rtl/fec/hfh_fix*.v))
FIX_MODELS  := $(shell cat dv/common_models/hfh_common_models.f)
FIX_CHK     := $(wildcard dv/checkers/hfh_fix_chk.sv)
FIX_PY      := $(FIX_DIR)/fix_gen.py $(FIX_DIR)/fix_check.py $(wildcard dv/fec/*.py)
FIX_SIM     := $(FIX_BUILD)/obj/Vtb_fix
FIX_SEED    := 31
FIX_TIMEOUT := 600

TESTS += $(FIX_TESTS)

# One simulator for every test. A failed build leaves no binary, so each test writes FAIL.
$(FIX_BUILD)/build.stamp: $(FIX_SRC) $(FIX_CHK) $(FIX_DIR)/tb_fix.sv $(FIX_DIR)/unit.mk \
    rtl/include/hfh_defs.vh rtl/include/hfh_fec_defs.vh
	@mkdir -p $(FIX_BUILD); rm -f $(FIX_SIM); \
	if [ -z "$(wildcard rtl/fec/hfh_fix.v)" ]; then \
	  echo "rtl/fec/hfh_fix.v is missing" > $(FIX_BUILD)/build.log; \
	elif $(VERILATOR) $(VFLAGS_SIM) --top-module tb_fix --Mdir $(FIX_BUILD)/obj -o Vtb_fix \
	     $(FIX_MODELS) $(FIX_SRC) $(FIX_CHK) $(FIX_DIR)/tb_fix.sv > $(FIX_BUILD)/build.log 2>&1; then \
	  touch $@; \
	else \
	  rm -f $@ $(FIX_SIM); echo "fix: build failed, see $(FIX_BUILD)/build.log"; \
	fi

$(addprefix $(RES)/,$(addsuffix .res,$(FIX_TESTS))): $(RES)/%.res: $(FIX_BUILD)/build.stamp $(FIX_PY)
	@dir=$(FIX_BUILD)/$*; rm -rf $$dir; mkdir -p $$dir $(RES); \
	if [ ! -x $(FIX_SIM) ]; then \
	  echo "FAIL build error: $$(head -c 200 $(FIX_BUILD)/build.log)" > $@; \
	elif ! $(PYTHON) -B $(FIX_DIR)/fix_gen.py --test $* --seed $(FIX_SEED) --out $$dir \
	     > $$dir/gen.log 2>&1; then \
	  echo "FAIL stimulus generation, see $$dir/gen.log" > $@; \
	else \
	  timeout $(FIX_TIMEOUT) $(FIX_SIM) $(VRUN_ARGS) +verilator+seed+$(FIX_SEED) +seed=$(FIX_SEED) \
	    +dir=$$dir $$(cat $$dir/plusargs.txt) > $$dir/run.log 2>&1; rc=$$?; \
	  if [ $$rc -ne 0 ] || ! grep -q '^TB DONE' $$dir/run.log; then \
	    echo "FAIL simulation exit $$rc: $$(grep -m1 -E '%Error|%Fatal|ERROR' $$dir/run.log)" > $@; \
	  else \
	    $(PYTHON) -B $(FIX_DIR)/fix_check.py --dir $$dir > $$dir/check.log 2>&1; \
	    if [ -s $$dir/verdict.txt ]; then cp $$dir/verdict.txt $@; \
	    else echo "FAIL checker did not run, see $$dir/check.log" > $@; fi; \
	  fi; \
	fi; \
	head -1 $@ | sed 's/^/$*: /'

# FEC UNITS TOGETHER
# hfh_fec with line streams in, and hold-store and arbiter models out. These tests measure
# the first rebuilt word of every block against the 64-cycle target.

FEC_TESTS   := fec_first_beat fec_first_beat_four fec_first_beat_worst fec_slow_two_blocks
FEC_BUILD   := $(BUILD)/fec
FEC_SRC     := $(shell cat rtl/common/hfh_common.f) rtl/rx/hfh_rx_fields.v \
               $(if $(wildcard rtl/fec/hfh_fec.f),$(shell cat rtl/fec/hfh_fec.f))
FEC_CHK     := $(wildcard dv/checkers/hfh_syn_chk.sv dv/checkers/hfh_era_chk.sv \
                 dv/checkers/hfh_kes_chk.sv dv/checkers/hfh_fix_chk.sv)
FEC_PY      := $(FIX_DIR)/fec_gen.py $(FIX_DIR)/fec_check.py dv/unit/syn/syn_gen.py \
               $(wildcard dv/fec/*.py)
FEC_SIM     := $(FEC_BUILD)/obj/Vtb_fec

TESTS += $(FEC_TESTS)

$(FEC_BUILD)/build.stamp: $(FEC_SRC) $(FEC_CHK) $(FIX_DIR)/tb_fec.sv $(FIX_DIR)/unit.mk \
    rtl/include/hfh_defs.vh rtl/include/hfh_fec_defs.vh
	@mkdir -p $(FEC_BUILD); rm -f $(FEC_SIM); \
	if [ -z "$(wildcard rtl/fec/hfh_fec.f)" ]; then \
	  echo "rtl/fec/hfh_fec.f is missing" > $(FEC_BUILD)/build.log; \
	elif $(VERILATOR) $(VFLAGS_SIM) --top-module tb_fec --Mdir $(FEC_BUILD)/obj -o Vtb_fec \
	     $(FIX_MODELS) $(FEC_SRC) $(FEC_CHK) $(FIX_DIR)/tb_fec.sv > $(FEC_BUILD)/build.log 2>&1; then \
	  touch $@; \
	else \
	  rm -f $@ $(FEC_SIM); echo "fec: build failed, see $(FEC_BUILD)/build.log"; \
	fi

$(addprefix $(RES)/,$(addsuffix .res,$(FEC_TESTS))): $(RES)/%.res: $(FEC_BUILD)/build.stamp $(FEC_PY)
	@dir=$(FEC_BUILD)/$*; rm -rf $$dir; mkdir -p $$dir $(RES); \
	if [ ! -x $(FEC_SIM) ]; then \
	  echo "FAIL build error: $$(head -c 200 $(FEC_BUILD)/build.log)" > $@; \
	elif ! $(PYTHON) -B $(FIX_DIR)/fec_gen.py --test $* --seed $(FIX_SEED) --out $$dir \
	     > $$dir/gen.log 2>&1; then \
	  echo "FAIL stimulus generation, see $$dir/gen.log" > $@; \
	else \
	  timeout $(FIX_TIMEOUT) $(FEC_SIM) $(VRUN_ARGS) +verilator+seed+$(FIX_SEED) +seed=$(FIX_SEED) \
	    +dir=$$dir $$(cat $$dir/plusargs.txt) > $$dir/run.log 2>&1; rc=$$?; \
	  if [ $$rc -ne 0 ] || ! grep -q '^TB DONE' $$dir/run.log; then \
	    echo "FAIL simulation exit $$rc: $$(grep -m1 -E '%Error|%Fatal|ERROR' $$dir/run.log)" > $@; \
	  else \
	    $(PYTHON) -B $(FIX_DIR)/fec_check.py --dir $$dir > $$dir/check.log 2>&1; \
	    if [ -s $$dir/verdict.txt ]; then cp $$dir/verdict.txt $@; \
	    else echo "FAIL checker did not run, see $$dir/check.log" > $@; fi; \
	  fi; \
	fi; \
	grep FIGURE $$dir/check.log 2>/dev/null | sed 's/^/$*: /'; \
	head -1 $@ | sed 's/^/$*: /'
