# DESIGNER SMOKE TEST OF HFH_ERA AND HFH_KES

KES_SMOKE_BUILD   := $(BUILD)/kes_smoke
KES_SMOKE_DIR     := dv/unit/kes_smoke
KES_SMOKE_RTL     := rtl/common/hfh_gf_mul.v rtl/common/hfh_gf_inv.v rtl/common/hfh_gf_pow.v \
                     $(sort $(wildcard rtl/fec/hfh_era*.v rtl/fec/hfh_kes*.v))
KES_SMOKE_CHK     := dv/checkers/hfh_era_chk.sv dv/checkers/hfh_kes_chk.sv
KES_SMOKE_SEED    := 20240611
KES_SMOKE_TIMEOUT := 600

TESTS += kes_smoke

.PHONY: kes_smoke
kes_smoke:
	@rm -f $(RES)/kes_smoke.res
	@$(MAKE) --no-print-directory $(RES)/kes_smoke.res
	@grep -h '^INFO' $(KES_SMOKE_BUILD)/run.log || true

$(RES)/kes_smoke.res: $(KES_SMOKE_RTL) $(KES_SMOKE_CHK) $(KES_SMOKE_DIR)/tb_kes_smoke.sv \
    $(KES_SMOKE_DIR)/gen.py $(KES_SMOKE_DIR)/unit.mk rtl/include/hfh_defs.vh rtl/include/hfh_fec_defs.vh
	@dir=$(KES_SMOKE_BUILD); rm -rf $$dir; mkdir -p $$dir $(RES); \
	if ! $(PYTHON) $(KES_SMOKE_DIR)/gen.py $$dir/vectors --seed $(KES_SMOKE_SEED) > $$dir/gen.log 2>&1; then \
	  echo "FAIL vector generation, see $$dir/gen.log" > $@; \
	elif ! $(VERILATOR) $(VFLAGS_SIM) --top-module tb_kes_smoke --Mdir $$dir/obj -o sim \
	     $(KES_SMOKE_RTL) $(KES_SMOKE_CHK) $(KES_SMOKE_DIR)/tb_kes_smoke.sv > $$dir/build.log 2>&1; then \
	  echo "FAIL build error, see $$dir/build.log" > $@; \
	else \
	  timeout $(KES_SMOKE_TIMEOUT) $$dir/obj/sim $(VRUN_ARGS) +verilator+seed+$(KES_SMOKE_SEED) \
	    +vectors=$$dir/vectors > $$dir/run.log 2>&1; rc=$$?; \
	  if [ $$rc -eq 0 ] && grep -q '^TEST PASS' $$dir/run.log && ! grep -q '%Error' $$dir/run.log; then \
	    echo PASS > $@; \
	  else \
	    echo "FAIL exit $$rc: $$(grep -m1 -E 'ERROR|%Error|TEST FAIL' $$dir/run.log)" > $@; \
	  fi; \
	fi; \
	cat $@ | head -1 | sed 's/^/kes_smoke: /'
