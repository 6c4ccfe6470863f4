# ARBITER HOLD PORTS DESIGNER SMOKE TEST
# A directed smoke test of the arbiter's hold ports with small hold and message unit models
# in the testbench. It is not the unit testbench of hfh_arb (dv/unit/arb).

ARB_SMOKE_TESTS := arb_smoke
ARB_SMOKE_BUILD := $(BUILD)/arb_smoke
ARB_SMOKE_DIR   := dv/unit/arb_smoke
ARB_SMOKE_RTL   := rtl/common/hfh_onehot.v \
                   rtl/arb/hfh_arb_cmp.v rtl/arb/hfh_arb_fields.v rtl/arb/hfh_arb_forward.v \
                   rtl/arb/hfh_arb_decide_hdr.v rtl/arb/hfh_arb_rec.v rtl/arb/hfh_arb_wb.v rtl/arb/hfh_arb_table.v \
                   rtl/arb/hfh_arb_decide.v rtl/arb/hfh_arb_state.v rtl/arb/hfh_arb_out.v \
                   rtl/arb/hfh_arb_res.v rtl/arb/hfh_arb_admit.v rtl/arb/hfh_arb_epoch.v \
                   rtl/arb/hfh_arb_stage1.v rtl/arb/hfh_arb.v
ARB_SMOKE_CHK   := dv/checkers/hfh_arb_chk.sv

TESTS += $(ARB_SMOKE_TESTS)

# The build never fails make: its status is read by the test rule.
$(ARB_SMOKE_BUILD)/build.status: $(ARB_SMOKE_RTL) $(ARB_SMOKE_CHK) $(ARB_SMOKE_DIR)/tb_arb_smoke.sv \
    $(ARB_SMOKE_DIR)/unit.mk rtl/include/hfh_defs.vh rtl/include/hfh_arb_defs.vh
	@mkdir -p $(ARB_SMOKE_BUILD)
	@if $(VERILATOR) $(VFLAGS_SIM) -CFLAGS -O0 --top-module tb_arb_smoke --Mdir $(ARB_SMOKE_BUILD)/obj \
	     -o sim $(ARB_SMOKE_RTL) $(ARB_SMOKE_CHK) $(ARB_SMOKE_DIR)/tb_arb_smoke.sv \
	     > $(ARB_SMOKE_BUILD)/build.log 2>&1; \
	then echo ok > $@; else echo "build error, see $(ARB_SMOKE_BUILD)/build.log" > $@; fi

$(addprefix $(RES)/,$(addsuffix .res,$(ARB_SMOKE_TESTS))): $(RES)/%.res: $(ARB_SMOKE_BUILD)/build.status
	@mkdir -p $(RES)
	@if [ "$$(cat $<)" != ok ]; then echo "FAIL $$(cat $<)" > $@; \
	else \
	  timeout 300 $(ARB_SMOKE_BUILD)/obj/sim $(VRUN_ARGS) > $(ARB_SMOKE_BUILD)/$*.log 2>&1; \
	  rc=$$?; \
	  if [ $$rc -eq 0 ] && grep -q '^PASS arb_smoke' $(ARB_SMOKE_BUILD)/$*.log && \
	     ! grep -q -E '%Error|%Warning|ERROR|FAIL' $(ARB_SMOKE_BUILD)/$*.log; then \
	    echo PASS > $@; \
	  else \
	    echo "FAIL exit $$rc: $$(grep -m1 -E 'FAIL|%Error|ERROR' $(ARB_SMOKE_BUILD)/$*.log)" > $@; \
	  fi; \
	fi; head -1 $@ | sed 's/^/$*: /'
