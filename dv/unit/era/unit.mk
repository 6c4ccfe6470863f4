# ERASURE LOCATOR AND WEIGHT TESTS

ERA_TESTS   := era_fast_each_e era_fast_edges era_slow era_mixed era_back_to_back era_clear era_random
ERA_BUILD   := $(BUILD)/era
ERA_DIR     := dv/unit/era
ERA_SRC     := $(shell cat rtl/common/hfh_common.f) $(sort $(wildcard rtl/fec/hfh_era*.v))
ERA_MODELS  := $(shell cat dv/common_models/hfh_common_models.f)
ERA_CHK     := $(wildcard dv/checkers/hfh_era_chk.sv)
ERA_PY      := $(ERA_DIR)/era_gen.py $(ERA_DIR)/era_check.py $(wildcard dv/fec/*.py)
ERA_SIM     := $(ERA_BUILD)/obj/Vtb_era
ERA_SEED    := 17
ERA_TIMEOUT := 300

TESTS += $(ERA_TESTS)

$(ERA_BUILD)/build.stamp: $(ERA_SRC) $(ERA_CHK) $(ERA_DIR)/tb_era.sv $(ERA_DIR)/unit.mk \
    rtl/include/hfh_defs.vh rtl/include/hfh_fec_defs.vh
	@mkdir -p $(ERA_BUILD); rm -f $(ERA_SIM); \
	if [ -z "$(wildcard rtl/fec/hfh_era.v)" ]; then \
	  echo "rtl/fec/hfh_era.v is missing" > $(ERA_BUILD)/build.log; \
	elif $(VERILATOR) $(VFLAGS_SIM) --top-module tb_era --Mdir $(ERA_BUILD)/obj -o Vtb_era \
	     $(ERA_MODELS) $(ERA_SRC) $(ERA_CHK) $(ERA_DIR)/tb_era.sv > $(ERA_BUILD)/build.log 2>&1; then \
	  touch $@; \
	else \
	  rm -f $@ $(ERA_SIM); echo "era: build failed, see $(ERA_BUILD)/build.log"; \
	fi

$(addprefix $(RES)/,$(addsuffix .res,$(ERA_TESTS))): $(RES)/%.res: $(ERA_BUILD)/build.stamp $(ERA_PY)
	@dir=$(ERA_BUILD)/$*; rm -rf $$dir; mkdir -p $$dir $(RES); \
	if [ ! -x $(ERA_SIM) ]; then \
	  echo "FAIL build error: $$(head -c 200 $(ERA_BUILD)/build.log)" > $@; \
	elif ! $(PYTHON) -B $(ERA_DIR)/era_gen.py --test $* --seed $(ERA_SEED) --out $$dir \
	     > $$dir/gen.log 2>&1; then \
	  echo "FAIL stimulus generation, see $$dir/gen.log" > $@; \
	else \
	  timeout $(ERA_TIMEOUT) $(ERA_SIM) $(VRUN_ARGS) +verilator+seed+$(ERA_SEED) +seed=$(ERA_SEED) \
	    +dir=$$dir $$(cat $$dir/plusargs.txt) > $$dir/run.log 2>&1; rc=$$?; \
	  if [ $$rc -ne 0 ] || ! grep -q '^TB DONE' $$dir/run.log; then \
	    echo "FAIL simulation exit $$rc: $$(grep -m1 -E '%Error|%Fatal|ERROR' $$dir/run.log)" > $@; \
	  else \
	    $(PYTHON) -B $(ERA_DIR)/era_check.py --dir $$dir > $$dir/check.log 2>&1; \
	    if [ -s $$dir/verdict.txt ]; then cp $$dir/verdict.txt $@; \
	    else echo "FAIL checker did not run, see $$dir/check.log" > $@; fi; \
	  fi; \
	fi; \
	head -1 $@ | sed 's/^/$*: /'
