# SYNDROME UNIT TESTS

SYN_TESTS   := syn_once syn_suspect syn_radio_lead syn_ab_lead syn_ab_lead_blocks syn_late_parity syn_no_slot \
               syn_slow syn_older_finish syn_four_freeze syn_chan_clear syn_clear syn_clear_place syn_reset_place \
               syn_overrun syn_overrun_mid syn_overrun_refill syn_overrun_erasure \
               syn_overrun_random_1 syn_overrun_random_2 syn_overrun_random_3
SYN_BUILD   := $(BUILD)/syn
SYN_DIR     := dv/unit/syn
SYN_SRC     := $(shell cat rtl/common/hfh_common.f) $(sort $(wildcard rtl/fec/hfh_syn*.v))
SYN_MODELS  := $(shell cat dv/common_models/hfh_common_models.f)
SYN_CHK     := $(wildcard dv/checkers/hfh_syn_chk.sv)
SYN_PY      := $(SYN_DIR)/syn_gen.py $(SYN_DIR)/syn_check.py $(wildcard dv/fec/*.py)
SYN_SIM     := $(SYN_BUILD)/obj/Vtb_syn
SYN_SEED    := 29
SYN_TIMEOUT := 300

TESTS += $(SYN_TESTS)

$(SYN_BUILD)/build.stamp: $(SYN_SRC) $(SYN_CHK) $(SYN_DIR)/tb_syn.sv $(SYN_DIR)/unit.mk \
    rtl/include/hfh_defs.vh rtl/include/hfh_fec_defs.vh
	@mkdir -p $(SYN_BUILD); rm -f $(SYN_SIM); \
	if [ -z "$(wildcard rtl/fec/hfh_syn.v)" ]; then \
	  echo "rtl/fec/hfh_syn.v is missing" > $(SYN_BUILD)/build.log; \
	elif $(VERILATOR) $(VFLAGS_SIM) --top-module tb_syn --Mdir $(SYN_BUILD)/obj -o Vtb_syn \
	     $(SYN_MODELS) $(SYN_SRC) $(SYN_CHK) $(SYN_DIR)/tb_syn.sv > $(SYN_BUILD)/build.log 2>&1; then \
	  touch $@; \
	else \
	  rm -f $@ $(SYN_SIM); echo "syn: build failed, see $(SYN_BUILD)/build.log"; \
	fi

$(addprefix $(RES)/,$(addsuffix .res,$(SYN_TESTS))): $(RES)/%.res: $(SYN_BUILD)/build.stamp $(SYN_PY)
	@dir=$(SYN_BUILD)/$*; rm -rf $$dir; mkdir -p $$dir $(RES); \
	if [ ! -x $(SYN_SIM) ]; then \
	  echo "FAIL build error: $$(head -c 200 $(SYN_BUILD)/build.log)" > $@; \
	elif ! $(PYTHON) -B $(SYN_DIR)/syn_gen.py --test $* --seed $(SYN_SEED) --out $$dir \
	     > $$dir/gen.log 2>&1; then \
	  echo "FAIL stimulus generation, see $$dir/gen.log" > $@; \
	else \
	  timeout $(SYN_TIMEOUT) $(SYN_SIM) $(VRUN_ARGS) +verilator+seed+$(SYN_SEED) +seed=$(SYN_SEED) \
	    +dir=$$dir $$(cat $$dir/plusargs.txt) > $$dir/run.log 2>&1; rc=$$?; \
	  if [ $$rc -ne 0 ] || ! grep -q '^TB DONE' $$dir/run.log; then \
	    echo "FAIL simulation exit $$rc: $$(grep -m1 -E '%Error|%Fatal|ERROR' $$dir/run.log)" > $@; \
	  else \
	    $(PYTHON) -B $(SYN_DIR)/syn_check.py --dir $$dir > $$dir/check.log 2>&1; \
	    if [ -s $$dir/verdict.txt ]; then cp $$dir/verdict.txt $@; \
	    else echo "FAIL checker did not run, see $$dir/check.log" > $@; fi; \
	  fi; \
	fi; \
	head -1 $@ | sed 's/^/$*: /'
