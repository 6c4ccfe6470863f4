# HOLD ORDERING DESIGNER SMOKE TESTS
# Not the unit testbench of hfh_hold. Their steps are listed in doc/hold.rst.

HOLD_SMOKE_TESTS := hold_smoke hold_smoke_random
HOLD_SMOKE_BUILD := $(BUILD)/hold_smoke
HOLD_SMOKE_DIR   := dv/unit/hold_smoke
HOLD_SMOKE_SRC   := rtl/common/hfh_fifo.v rtl/common/hfh_skid.v rtl/common/hfh_ram_1r1w.v \
                    rtl/common/hfh_ram_sp.v $(shell cat rtl/hold/hfh_hold_store.f) \
                    $(shell cat rtl/hold/hfh_hold.f)
HOLD_SMOKE_CHK   := dv/checkers/hfh_axis_chk.sv dv/checkers/hfh_fifo_chk.sv \
                    dv/checkers/hfh_ram_chk.sv dv/checkers/hfh_hold_store_chk.sv \
                    dv/checkers/hfh_hold_chk.sv

TESTS += $(HOLD_SMOKE_TESTS)

hold_smoke_args        :=
hold_smoke_random_args := +random +seed=11

# The build never fails make: its status is read by both test rules.
$(HOLD_SMOKE_BUILD)/build.status: $(HOLD_SMOKE_SRC) $(HOLD_SMOKE_CHK) \
    $(HOLD_SMOKE_DIR)/tb_hold_smoke.sv $(HOLD_SMOKE_DIR)/unit.mk rtl/include/hfh_defs.vh
	@mkdir -p $(HOLD_SMOKE_BUILD)
	@if $(VERILATOR) $(VFLAGS_SIM) --top-module tb_hold_smoke --Mdir $(HOLD_SMOKE_BUILD)/obj -o sim \
	     $(HOLD_SMOKE_SRC) $(HOLD_SMOKE_CHK) $(HOLD_SMOKE_DIR)/tb_hold_smoke.sv \
	     > $(HOLD_SMOKE_BUILD)/build.log 2>&1; \
	then echo ok > $@; else echo "build error, see $(HOLD_SMOKE_BUILD)/build.log" > $@; fi

$(addprefix $(RES)/,$(addsuffix .res,$(HOLD_SMOKE_TESTS))): $(RES)/%.res: $(HOLD_SMOKE_BUILD)/build.status
	@mkdir -p $(RES)
	@if [ "$$(cat $<)" != ok ]; then echo "FAIL $$(cat $<)" > $@; \
	else \
	  timeout 300 $(HOLD_SMOKE_BUILD)/obj/sim $($*_args) $(VRUN_ARGS) > $(HOLD_SMOKE_BUILD)/$*.log 2>&1; \
	  rc=$$?; \
	  if [ $$rc -eq 0 ] && grep -q '^PASS hold_smoke' $(HOLD_SMOKE_BUILD)/$*.log && \
	     ! grep -q -E '%Error|%Warning|ERROR' $(HOLD_SMOKE_BUILD)/$*.log; then \
	    echo PASS > $@; \
	  else \
	    echo "FAIL exit $$rc: $$(grep -m1 -E 'FAIL|%Error|ERROR' $(HOLD_SMOKE_BUILD)/$*.log)" > $@; \
	  fi; \
	fi; head -1 $@ | sed 's/^/$*: /'
