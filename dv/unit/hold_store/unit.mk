# HOLD STORE DESIGNER SMOKE TEST
# Not the unit testbench of hfh_hold. Its phases are listed in doc/hold_store.rst.

HOLD_STORE_TESTS   := hold_store_smoke
HOLD_STORE_BUILD   := $(BUILD)/hold_store
HOLD_STORE_DIR     := dv/unit/hold_store
HOLD_STORE_SRC     := rtl/common/hfh_fifo.v rtl/common/hfh_skid.v rtl/common/hfh_ram_1r1w.v \
                      rtl/common/hfh_ram_sp.v $(shell cat rtl/hold/hfh_hold_store.f)
HOLD_STORE_CHK     := dv/checkers/hfh_axis_chk.sv dv/checkers/hfh_fifo_chk.sv \
                      dv/checkers/hfh_ram_chk.sv dv/checkers/hfh_hold_store_chk.sv
HOLD_STORE_SEED    := 11
HOLD_STORE_TIMEOUT := 900

TESTS += $(HOLD_STORE_TESTS)

$(RES)/hold_store_smoke.res: $(HOLD_STORE_SRC) $(HOLD_STORE_CHK) $(HOLD_STORE_DIR)/tb_hold_store.sv \
    $(HOLD_STORE_DIR)/unit.mk rtl/include/hfh_hold_store_defs.vh
	@dir=$(HOLD_STORE_BUILD)/smoke; rm -rf $$dir; mkdir -p $$dir $(RES); \
	if ! $(VERILATOR) $(VFLAGS_SIM) --top-module tb_hold_store --Mdir $$dir/obj -o sim \
	     $(HOLD_STORE_SRC) $(HOLD_STORE_CHK) $(HOLD_STORE_DIR)/tb_hold_store.sv \
	     > $$dir/build.log 2>&1; then \
	  echo "FAIL build error, see $$dir/build.log" > $@; \
	else \
	  timeout $(HOLD_STORE_TIMEOUT) $$dir/obj/sim $(VRUN_ARGS) +verilator+seed+$(HOLD_STORE_SEED) \
	    +seed=$(HOLD_STORE_SEED) > $$dir/run.log 2>&1; rc=$$?; \
	  if [ $$rc -eq 0 ] && grep -q '^TEST PASS' $$dir/run.log; then \
	    echo PASS > $@; \
	  else \
	    echo "FAIL exit $$rc: $$(grep -m1 -E 'ERROR|%Error|TEST FAIL' $$dir/run.log)" > $@; \
	  fi; \
	fi; \
	cat $@ | head -1 | sed 's/^/hold_store_smoke: /'
