# HFH_FIX AND HFH_FEC DESIGNER SMOKE TESTS
# Models of hfh_syn, hfh_era, hfh_kes and the hold store feed hfh_fix from vectors made by
# gen.py. The independent FEC unit testbenches are elsewhere.

FIX_SMOKE_TESTS := fix_smoke_basic fix_smoke_busy fix_smoke_reset fix_smoke_quiesce
FIX_SMOKE_BUILD := $(BUILD)/fix_smoke
FIX_SMOKE_DIR   := dv/unit/fix_smoke
FIX_SMOKE_RTL   := $(shell cat rtl/common/hfh_common.f) rtl/rx/hfh_rx_fields.v \
                   $(sort $(wildcard rtl/fec/hfh_fix*.v))
FIX_SMOKE_DV    := dv/checkers/hfh_fifo_chk.sv dv/checkers/hfh_ram_chk.sv \
                   dv/checkers/hfh_fix_chk.sv $(FIX_SMOKE_DIR)/tb_fix_smoke.sv
FIX_SMOKE_BIN   := $(FIX_SMOKE_BUILD)/obj/sim
FIX_SMOKE_SEED  := 7

TESTS += $(FIX_SMOKE_TESTS)

$(FIX_SMOKE_BUILD)/build.status: $(FIX_SMOKE_RTL) $(FIX_SMOKE_DV) rtl/include/hfh_defs.vh \
    rtl/include/hfh_fec_defs.vh $(FIX_SMOKE_DIR)/unit.mk
	@mkdir -p $(FIX_SMOKE_BUILD)
	@if $(VERILATOR) $(VFLAGS_SIM) -CFLAGS -O0 -j 2 --timescale 1ns/1ps --top-module tb_fix_smoke -Mdir $(FIX_SMOKE_BUILD)/obj -o sim \
	    $(FIX_SMOKE_RTL) $(FIX_SMOKE_DV) > $(FIX_SMOKE_BUILD)/build.log 2>&1; \
	then echo ok > $@; else echo "build failed, see $(FIX_SMOKE_BUILD)/build.log" > $@; fi

$(addprefix $(RES)/,$(addsuffix .res,$(FIX_SMOKE_TESTS))): $(RES)/fix_smoke_%.res: \
    $(FIX_SMOKE_BUILD)/build.status $(FIX_SMOKE_DIR)/gen.py
	@dir=$(FIX_SMOKE_BUILD)/$*; mkdir -p $$dir $(RES); \
	if [ "$$(cat $<)" != ok ]; then echo "FAIL $$(cat $<)" > $@; \
	elif ! $(PYTHON) $(FIX_SMOKE_DIR)/gen.py $* $$dir --seed $(FIX_SMOKE_SEED) > $$dir/gen.log 2>&1; then \
	  echo "FAIL vector generation, see $$dir/gen.log" > $@; \
	else \
	  echo "FAIL did not finish" > $@; \
	  timeout 600 $(FIX_SMOKE_BIN) $(VRUN_ARGS) +verilator+seed+$(FIX_SMOKE_SEED) +seed=$(FIX_SMOKE_SEED) \
	    +dir=$$dir +res=$(abspath $@) > $$dir/run.log 2>&1; rc=$$?; \
	  if [ $$rc -ne 0 ]; then echo "FAIL exit code $$rc, see $$dir/run.log" > $@; fi; \
	fi; head -1 $@ | sed 's/^/fix_smoke_$*: /'

# hfh_fec as a whole: radio blocks on R, the hold store modelled, latency to the first
# rebuilt word measured against the 64-cycle target.
FEC_SMOKE_TESTS := fix_smoke_fec_spread fix_smoke_fec_burst fix_smoke_fec_burst5

# Scenario and generator seed per test
fec_smoke_scenario_spread := spread
fec_smoke_scenario_burst  := burst
fec_smoke_scenario_burst5 := burst
fec_smoke_seed_spread     := $(FIX_SMOKE_SEED)
fec_smoke_seed_burst      := $(FIX_SMOKE_SEED)
fec_smoke_seed_burst5     := 5

FEC_SMOKE_BUILD := $(BUILD)/fec_smoke
FEC_SMOKE_RTL   := $(shell cat rtl/common/hfh_common.f) rtl/rx/hfh_rx_fields.v \
                   $(shell cat rtl/fec/hfh_fec.f)
FEC_SMOKE_DV    := dv/checkers/hfh_fifo_chk.sv dv/checkers/hfh_ram_chk.sv \
                   $(wildcard dv/checkers/hfh_syn_chk.sv dv/checkers/hfh_era_chk.sv \
                   dv/checkers/hfh_kes_chk.sv) dv/checkers/hfh_fix_chk.sv \
                   dv/checkers/hfh_fec_chk.sv $(FIX_SMOKE_DIR)/tb_fec_smoke.sv
FEC_SMOKE_BIN   := $(FEC_SMOKE_BUILD)/obj/sim

TESTS += $(FEC_SMOKE_TESTS)

$(FEC_SMOKE_BUILD)/build.status: $(FEC_SMOKE_RTL) $(FEC_SMOKE_DV) rtl/fec/hfh_fec.f \
    rtl/include/hfh_defs.vh rtl/include/hfh_fec_defs.vh $(FIX_SMOKE_DIR)/unit.mk
	@mkdir -p $(FEC_SMOKE_BUILD)
	@if $(VERILATOR) $(VFLAGS_SIM) -CFLAGS -O0 -j 2 --timescale 1ns/1ps --top-module tb_fec_smoke \
	    -Mdir $(FEC_SMOKE_BUILD)/obj -o sim $(FEC_SMOKE_RTL) $(FEC_SMOKE_DV) \
	    > $(FEC_SMOKE_BUILD)/build.log 2>&1; \
	then echo ok > $@; else echo "build failed, see $(FEC_SMOKE_BUILD)/build.log" > $@; fi

$(addprefix $(RES)/,$(addsuffix .res,$(FEC_SMOKE_TESTS))): $(RES)/fix_smoke_fec_%.res: \
    $(FEC_SMOKE_BUILD)/build.status $(FIX_SMOKE_DIR)/gen_fec.py dv/stim/radio.py
	@dir=$(FEC_SMOKE_BUILD)/$*; mkdir -p $$dir $(RES); \
	if [ "$$(cat $<)" != ok ]; then echo "FAIL $$(cat $<)" > $@; \
	elif ! $(PYTHON) $(FIX_SMOKE_DIR)/gen_fec.py $(fec_smoke_scenario_$*) $$dir \
	     --seed $(fec_smoke_seed_$*) > $$dir/gen.log 2>&1; then \
	  echo "FAIL vector generation, see $$dir/gen.log" > $@; \
	else \
	  echo "FAIL did not finish" > $@; \
	  timeout 600 $(FEC_SMOKE_BIN) $(VRUN_ARGS) +verilator+seed+$(FIX_SMOKE_SEED) +seed=$(FIX_SMOKE_SEED) \
	    +dir=$$dir +res=$(abspath $@) > $$dir/run.log 2>&1; rc=$$?; \
	  if [ $$rc -ne 0 ]; then echo "FAIL exit code $$rc, see $$dir/run.log" > $@; fi; \
	fi; head -1 $@ | sed 's/^/fix_smoke_fec_$*: /'
