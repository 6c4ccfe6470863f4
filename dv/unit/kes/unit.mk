# KEY-EQUATION SOLVER TESTS

KES_TESTS   := kes_e0_t8 kes_e14_t1 kes_e16 kes_slow_path kes_lanes kes_odd kes_odd_fail kes_odd_correct kes_past_bound kes_small kes_queue \
               kes_abandon kes_clear kes_random
KES_BUILD   := $(BUILD)/kes
KES_DIR     := dv/unit/kes
KES_SRC     := $(shell cat rtl/common/hfh_common.f) $(sort $(wildcard rtl/fec/hfh_kes*.v))
KES_MODELS  := $(shell cat dv/common_models/hfh_common_models.f)
KES_CHK     := $(wildcard dv/checkers/hfh_kes_chk.sv)
KES_PY      := $(KES_DIR)/kes_gen.py $(KES_DIR)/kes_check.py $(wildcard dv/fec/*.py)
KES_SIM     := $(KES_BUILD)/obj/Vtb_kes
KES_SEED    := 23
KES_TIMEOUT := 300

TESTS += $(KES_TESTS)

$(KES_BUILD)/build.stamp: $(KES_SRC) $(KES_CHK) $(KES_DIR)/tb_kes.sv $(KES_DIR)/unit.mk \
    rtl/include/hfh_defs.vh rtl/include/hfh_fec_defs.vh
	@mkdir -p $(KES_BUILD); rm -f $(KES_SIM); \
	if [ -z "$(wildcard rtl/fec/hfh_kes.v)" ]; then \
	  echo "rtl/fec/hfh_kes.v is missing" > $(KES_BUILD)/build.log; \
	elif $(VERILATOR) $(VFLAGS_SIM) --top-module tb_kes --Mdir $(KES_BUILD)/obj -o Vtb_kes \
	     $(KES_MODELS) $(KES_SRC) $(KES_CHK) $(KES_DIR)/tb_kes.sv > $(KES_BUILD)/build.log 2>&1; then \
	  touch $@; \
	else \
	  rm -f $@ $(KES_SIM); echo "kes: build failed, see $(KES_BUILD)/build.log"; \
	fi

$(addprefix $(RES)/,$(addsuffix .res,$(KES_TESTS))): $(RES)/%.res: $(KES_BUILD)/build.stamp $(KES_PY)
	@dir=$(KES_BUILD)/$*; rm -rf $$dir; mkdir -p $$dir $(RES); \
	if [ ! -x $(KES_SIM) ]; then \
	  echo "FAIL build error: $$(head -c 200 $(KES_BUILD)/build.log)" > $@; \
	elif ! $(PYTHON) -B $(KES_DIR)/kes_gen.py --test $* --seed $(KES_SEED) --out $$dir \
	     > $$dir/gen.log 2>&1; then \
	  echo "FAIL stimulus generation, see $$dir/gen.log" > $@; \
	else \
	  timeout $(KES_TIMEOUT) $(KES_SIM) $(VRUN_ARGS) +verilator+seed+$(KES_SEED) +seed=$(KES_SEED) \
	    +dir=$$dir $$(cat $$dir/plusargs.txt) > $$dir/run.log 2>&1; rc=$$?; \
	  if [ $$rc -ne 0 ] || ! grep -q '^TB DONE' $$dir/run.log; then \
	    echo "FAIL simulation exit $$rc: $$(grep -m1 -E '%Error|%Fatal|ERROR' $$dir/run.log)" > $@; \
	  else \
	    $(PYTHON) -B $(KES_DIR)/kes_check.py --dir $$dir > $$dir/check.log 2>&1; \
	    if [ -s $$dir/verdict.txt ]; then cp $$dir/verdict.txt $@; \
	    else echo "FAIL checker did not run, see $$dir/check.log" > $@; fi; \
	  fi; \
	fi; \
	head -1 $@ | sed 's/^/$*: /'

# SLOW-PATH FIGURE
# hfh_era in front of hfh_kes, so the figure runs from the job record to the last column
# written back. The close of the block in hfh_syn is not included.

KES_ERA_BUILD := $(BUILD)/kes_era
KES_ERA_SIM   := $(KES_ERA_BUILD)/obj/Vtb_kes
KES_ERA_SRC   := $(KES_SRC) $(sort $(wildcard rtl/fec/hfh_era*.v))

TESTS += kes_era_slow_path

$(KES_ERA_BUILD)/build.stamp: $(KES_ERA_SRC) $(KES_CHK) $(KES_DIR)/tb_kes.sv $(KES_DIR)/unit.mk \
    rtl/include/hfh_defs.vh rtl/include/hfh_fec_defs.vh
	@mkdir -p $(KES_ERA_BUILD); rm -f $(KES_ERA_SIM); \
	if [ -z "$(wildcard rtl/fec/hfh_kes.v)" ] || [ -z "$(wildcard rtl/fec/hfh_era.v)" ]; then \
	  echo "rtl/fec/hfh_kes.v or rtl/fec/hfh_era.v is missing" > $(KES_ERA_BUILD)/build.log; \
	elif $(VERILATOR) $(VFLAGS_SIM) -DKES_WITH_ERA --top-module tb_kes --Mdir $(KES_ERA_BUILD)/obj \
	     -o Vtb_kes $(KES_MODELS) $(KES_ERA_SRC) $(KES_CHK) $(wildcard dv/checkers/hfh_era_chk.sv) \
	     $(KES_DIR)/tb_kes.sv > $(KES_ERA_BUILD)/build.log 2>&1; then \
	  touch $@; \
	else \
	  rm -f $@ $(KES_ERA_SIM); echo "kes_era: build failed, see $(KES_ERA_BUILD)/build.log"; \
	fi

$(RES)/kes_era_slow_path.res: $(KES_ERA_BUILD)/build.stamp $(KES_PY)
	@dir=$(KES_ERA_BUILD)/kes_era_slow_path; rm -rf $$dir; mkdir -p $$dir $(RES); \
	if [ ! -x $(KES_ERA_SIM) ]; then \
	  echo "FAIL build error: $$(head -c 200 $(KES_ERA_BUILD)/build.log)" > $@; \
	elif ! $(PYTHON) -B $(KES_DIR)/kes_gen.py --test kes_era_slow_path --seed $(KES_SEED) --out $$dir \
	     > $$dir/gen.log 2>&1; then \
	  echo "FAIL stimulus generation, see $$dir/gen.log" > $@; \
	else \
	  timeout $(KES_TIMEOUT) $(KES_ERA_SIM) $(VRUN_ARGS) +verilator+seed+$(KES_SEED) +seed=$(KES_SEED) \
	    +dir=$$dir $$(cat $$dir/plusargs.txt) > $$dir/run.log 2>&1; rc=$$?; \
	  if [ $$rc -ne 0 ] || ! grep -q '^TB DONE' $$dir/run.log; then \
	    echo "FAIL simulation exit $$rc: $$(grep -m1 -E '%Error|%Fatal|ERROR' $$dir/run.log)" > $@; \
	  else \
	    $(PYTHON) -B $(KES_DIR)/kes_check.py --dir $$dir > $$dir/check.log 2>&1; \
	    if [ -s $$dir/verdict.txt ]; then cp $$dir/verdict.txt $@; \
	    else echo "FAIL checker did not run, see $$dir/check.log" > $@; fi; \
	  fi; \
	fi; \
	grep FIGURE $$dir/check.log 2>/dev/null | sed 's/^/kes_era_slow_path: /'; \
	head -1 $@ | sed 's/^/kes_era_slow_path: /'
