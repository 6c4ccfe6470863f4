# HFH_SYN DESIGNER SMOKE TESTS
# Written with the RTL. The unit testbench of the FEC units is separate.

SYN_SMOKE_TESTS := syn_smoke syn_finish_order syn_stress_1 syn_stress_2 syn_stress_3 syn_stress_4 \
                   syn_stress_5 syn_stress_6 syn_macro_smoke syn_macro_stress
SYN_SMOKE_BUILD := $(BUILD)/syn_smoke
SYN_SMOKE_DIR   := dv/unit/syn_smoke
SYN_SMOKE_RTL   := $(shell cat rtl/common/hfh_common.f) $(sort $(wildcard rtl/fec/hfh_syn*.v))
SYN_SMOKE_CHK   := dv/checkers/hfh_fifo_chk.sv dv/checkers/hfh_ram_chk.sv \
                   dv/checkers/hfh_syn_chk.sv
SYN_SMOKE_BIN   := $(SYN_SMOKE_BUILD)/obj/sim
SYN_MACRO_BIN   := $(SYN_SMOKE_BUILD)/macro/sim
SYN_MODELS      := $(shell cat dv/common_models/hfh_common_models.f)

syn_seed_syn_smoke    := 7
syn_seed_syn_stress_1 := 101
syn_seed_syn_stress_2 := 202
syn_seed_syn_stress_3 := 303
syn_seed_syn_stress_4 := 404
syn_args_syn_stress_3 := --blocks 10
syn_args_syn_stress_4 := --blocks 8 --burst
syn_seed_syn_stress_5 := 505
syn_seed_syn_stress_6 := 606
syn_plus_syn_stress_5 := +clear_at=9000
syn_plus_syn_stress_6 := +reset_at=12000

TESTS += $(SYN_SMOKE_TESTS)

# The build never fails make: its status is read by every test rule.
$(SYN_SMOKE_BUILD)/build.status: $(SYN_SMOKE_RTL) $(SYN_SMOKE_CHK) \
    $(SYN_SMOKE_DIR)/tb_syn_smoke.sv $(SYN_SMOKE_DIR)/unit.mk rtl/include/hfh_defs.vh \
    rtl/include/hfh_fec_defs.vh
	@mkdir -p $(SYN_SMOKE_BUILD)
	@if $(VERILATOR) $(VFLAGS_SIM) --top-module tb_syn_smoke --Mdir $(SYN_SMOKE_BUILD)/obj -o sim \
	    $(SYN_SMOKE_RTL) $(SYN_SMOKE_CHK) $(SYN_SMOKE_DIR)/tb_syn_smoke.sv \
	    > $(SYN_SMOKE_BUILD)/build.log 2>&1; \
	then echo ok > $@; else echo "build failed, see $(SYN_SMOKE_BUILD)/build.log" > $@; fi

# The same bench on the ASAP7 macro mapping, with the macro models of dv/common_models.
$(SYN_SMOKE_BUILD)/macro.status: $(SYN_SMOKE_RTL) $(SYN_SMOKE_CHK) $(SYN_MODELS) \
    $(SYN_SMOKE_DIR)/tb_syn_smoke.sv $(SYN_SMOKE_DIR)/unit.mk rtl/include/hfh_defs.vh \
    rtl/include/hfh_fec_defs.vh
	@mkdir -p $(SYN_SMOKE_BUILD)
	@if $(VERILATOR) $(VFLAGS_SIM) -DHFH_ASAP7_MACROS --top-module tb_syn_smoke \
	    --Mdir $(SYN_SMOKE_BUILD)/macro -o sim $(SYN_MODELS) $(SYN_SMOKE_RTL) $(SYN_SMOKE_CHK) \
	    $(SYN_SMOKE_DIR)/tb_syn_smoke.sv > $(SYN_SMOKE_BUILD)/macro.log 2>&1; \
	then echo ok > $@; else echo "build failed, see $(SYN_SMOKE_BUILD)/macro.log" > $@; fi

$(RES)/syn_macro_smoke.res: $(SYN_SMOKE_BUILD)/macro.status $(SYN_SMOKE_DIR)/gen.py
	@dir=$(SYN_SMOKE_BUILD)/syn_macro_smoke; rm -rf $$dir; mkdir -p $$dir $(RES); \
	if [ "$$(cat $<)" != ok ]; then echo "FAIL $$(cat $<)" > $@; \
	elif ! $(PYTHON) $(SYN_SMOKE_DIR)/gen.py $$dir --seed $(syn_seed_syn_smoke) > $$dir/gen.log 2>&1; then \
	  echo "FAIL vector generation, see $$dir/gen.log" > $@; \
	else \
	  timeout 600 $(SYN_MACRO_BIN) $(VRUN_ARGS) +verilator+seed+$(syn_seed_syn_smoke) +vectors=$$dir \
	    > $$dir/run.log 2>&1; rc=$$?; \
	  if [ $$rc -eq 0 ] && grep -q '^TEST PASS' $$dir/run.log; then echo PASS > $@; \
	  else echo "FAIL exit $$rc: $$(grep -m1 -E 'ERROR|%Error|TEST FAIL' $$dir/run.log)" > $@; fi; \
	fi; head -1 $@ | sed 's/^/syn_macro_smoke: /'

$(RES)/syn_macro_stress.res: $(SYN_SMOKE_BUILD)/macro.status $(SYN_SMOKE_DIR)/gen_stress.py \
    $(SYN_SMOKE_DIR)/check_stress.py
	@dir=$(SYN_SMOKE_BUILD)/syn_macro_stress; rm -rf $$dir; mkdir -p $$dir $(RES); \
	if [ "$$(cat $<)" != ok ]; then echo "FAIL $$(cat $<)" > $@; \
	elif ! $(PYTHON) $(SYN_SMOKE_DIR)/gen_stress.py $$dir --seed 707 --blocks 8 --burst \
	    > $$dir/gen.log 2>&1; then \
	  echo "FAIL vector generation, see $$dir/gen.log" > $@; \
	else \
	  timeout 600 $(SYN_MACRO_BIN) $(VRUN_ARGS) +verilator+seed+707 +vectors=$$dir +stress \
	    > $$dir/run.log 2>&1; rc=$$?; \
	  if [ $$rc -ne 0 ] || ! grep -q '^TEST PASS' $$dir/run.log; then \
	    echo "FAIL exit $$rc: $$(grep -m1 -E 'ERROR|%Error|TEST FAIL' $$dir/run.log)" > $@; \
	  elif ! timeout 900 $(PYTHON) $(SYN_SMOKE_DIR)/check_stress.py $$dir > $$dir/check.log 2>&1; then \
	    echo "FAIL check: $$(grep -m1 -E 'ERROR|Traceback|TEST FAIL' $$dir/check.log)" > $@; \
	  else echo PASS > $@; fi; \
	fi; head -1 $@ | sed 's/^/syn_macro_stress: /'

$(RES)/syn_smoke.res: $(SYN_SMOKE_BUILD)/build.status $(SYN_SMOKE_DIR)/gen.py
	@dir=$(SYN_SMOKE_BUILD)/syn_smoke; rm -rf $$dir; mkdir -p $$dir $(RES); \
	if [ "$$(cat $<)" != ok ]; then echo "FAIL $$(cat $<)" > $@; \
	elif ! $(PYTHON) $(SYN_SMOKE_DIR)/gen.py $$dir --seed $(syn_seed_syn_smoke) > $$dir/gen.log 2>&1; then \
	  echo "FAIL vector generation, see $$dir/gen.log" > $@; \
	else \
	  timeout 600 $(SYN_SMOKE_BIN) $(VRUN_ARGS) +verilator+seed+$(syn_seed_syn_smoke) +vectors=$$dir \
	    > $$dir/run.log 2>&1; rc=$$?; \
	  if [ $$rc -eq 0 ] && grep -q '^TEST PASS' $$dir/run.log; then echo PASS > $@; \
	  else echo "FAIL exit $$rc: $$(grep -m1 -E 'ERROR|%Error|TEST FAIL' $$dir/run.log)" > $@; fi; \
	fi; head -1 $@ | sed 's/^/syn_smoke: /'

# Block 8 completes while block 7's job is open, and a late copy of block 8 follows.
$(RES)/syn_finish_order.res: $(SYN_SMOKE_BUILD)/build.status $(SYN_SMOKE_DIR)/gen.py
	@dir=$(SYN_SMOKE_BUILD)/syn_finish_order; rm -rf $$dir; mkdir -p $$dir $(RES); \
	if [ "$$(cat $<)" != ok ]; then echo "FAIL $$(cat $<)" > $@; \
	elif ! $(PYTHON) $(SYN_SMOKE_DIR)/gen.py $$dir --seed $(syn_seed_syn_smoke) --scenario finish_order \
	    > $$dir/gen.log 2>&1; then \
	  echo "FAIL vector generation, see $$dir/gen.log" > $@; \
	else \
	  timeout 600 $(SYN_SMOKE_BIN) $(VRUN_ARGS) +verilator+seed+$(syn_seed_syn_smoke) +vectors=$$dir \
	    > $$dir/run.log 2>&1; rc=$$?; \
	  if [ $$rc -eq 0 ] && grep -q '^TEST PASS' $$dir/run.log; then echo PASS > $@; \
	  else echo "FAIL exit $$rc: $$(grep -m1 -E 'ERROR|%Error|TEST FAIL' $$dir/run.log)" > $@; fi; \
	fi; head -1 $@ | sed 's/^/syn_finish_order: /'

$(RES)/syn_stress_%.res: $(SYN_SMOKE_BUILD)/build.status $(SYN_SMOKE_DIR)/gen_stress.py \
    $(SYN_SMOKE_DIR)/check_stress.py
	@t=syn_stress_$*; dir=$(SYN_SMOKE_BUILD)/$$t; rm -rf $$dir; mkdir -p $$dir $(RES); \
	if [ "$$(cat $<)" != ok ]; then echo "FAIL $$(cat $<)" > $@; \
	elif ! $(PYTHON) $(SYN_SMOKE_DIR)/gen_stress.py $$dir --seed $(syn_seed_syn_stress_$*) \
	    $(syn_args_syn_stress_$*) > $$dir/gen.log 2>&1; then \
	  echo "FAIL vector generation, see $$dir/gen.log" > $@; \
	else \
	  timeout 600 $(SYN_SMOKE_BIN) $(VRUN_ARGS) +verilator+seed+$(syn_seed_syn_stress_$*) \
	    +vectors=$$dir +stress $(syn_plus_syn_stress_$*) > $$dir/run.log 2>&1; rc=$$?; \
	  if [ $$rc -ne 0 ] || ! grep -q '^TEST PASS' $$dir/run.log; then \
	    echo "FAIL exit $$rc: $$(grep -m1 -E 'ERROR|%Error|TEST FAIL' $$dir/run.log)" > $@; \
	  elif ! timeout 900 $(PYTHON) $(SYN_SMOKE_DIR)/check_stress.py $$dir > $$dir/check.log 2>&1; then \
	    echo "FAIL check: $$(grep -m1 -E 'ERROR|Traceback|TEST FAIL' $$dir/check.log)" > $@; \
	  else echo PASS > $@; fi; \
	fi; head -1 $@ | sed "s/^/$$t: /"
