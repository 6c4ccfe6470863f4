# COMMON LIBRARY TESTS

COMMON_TESTS   := common_gf common_crc common_fifo common_skid common_ram common_ram_macro \
                  common_rst common_chk
COMMON_BUILD   := $(BUILD)/common
COMMON_DIR     := dv/unit/common
COMMON_SRC     := $(shell cat rtl/common/hfh_common.f)
COMMON_MODELS  := $(shell cat dv/common_models/hfh_common_models.f)
COMMON_CHK     := $(sort $(wildcard dv/checkers/*.sv))
COMMON_SEED    := 20240611
COMMON_TIMEOUT := 600

TESTS += $(COMMON_TESTS)

# Per test: testbench top, vector set and extra Verilator arguments
$(RES)/common_gf.res:        COMMON_TOP := tb_gf
$(RES)/common_gf.res:        COMMON_VEC := gf
$(RES)/common_crc.res:       COMMON_TOP := tb_crc
$(RES)/common_crc.res:       COMMON_VEC := crc
$(RES)/common_fifo.res:      COMMON_TOP := tb_fifo
$(RES)/common_skid.res:      COMMON_TOP := tb_skid
$(RES)/common_ram.res:       COMMON_TOP := tb_ram
$(RES)/common_ram_macro.res: COMMON_TOP := tb_ram
$(RES)/common_ram_macro.res: COMMON_ARGS := -DHFH_ASAP7_MACROS
$(RES)/common_rst.res:       COMMON_TOP := tb_rst
$(RES)/common_chk.res:       COMMON_TOP := tb_chk

# The checker test passes only when every planted protocol violation fires its assertion.
$(RES)/common_chk.res:       COMMON_RUN := $(COMMON_DIR)/run_chk.sh

$(RES)/common_gf.res:        $(COMMON_DIR)/tb_gf.sv
$(RES)/common_crc.res:       $(COMMON_DIR)/tb_crc.sv
$(RES)/common_fifo.res:      $(COMMON_DIR)/tb_fifo.sv
$(RES)/common_skid.res:      $(COMMON_DIR)/tb_skid.sv
$(RES)/common_ram.res:       $(COMMON_DIR)/tb_ram.sv
$(RES)/common_ram_macro.res: $(COMMON_DIR)/tb_ram.sv
$(RES)/common_rst.res:       $(COMMON_DIR)/tb_rst.sv
$(RES)/common_chk.res:       $(COMMON_DIR)/tb_chk.sv $(COMMON_DIR)/run_chk.sh

$(addprefix $(RES)/,$(addsuffix .res,$(COMMON_TESTS))): $(RES)/%.res: \
    $(COMMON_SRC) $(COMMON_MODELS) $(COMMON_CHK) $(COMMON_DIR)/vectors.py $(COMMON_DIR)/unit.mk
	@dir=$(COMMON_BUILD)/$*; rm -rf $$dir; mkdir -p $$dir $(RES); \
	if [ -n "$(COMMON_VEC)" ] && \
	   ! $(PYTHON) $(COMMON_DIR)/vectors.py $(COMMON_VEC) $$dir --seed $(COMMON_SEED) \
	     > $$dir/vectors.log 2>&1; then \
	  echo "FAIL vector generation, see $$dir/vectors.log" > $@; \
	elif ! $(VERILATOR) $(VFLAGS_SIM) --top-module $(COMMON_TOP) --Mdir $$dir/obj -o sim \
	     $(COMMON_ARGS) $(COMMON_MODELS) $(COMMON_SRC) $(COMMON_CHK) $(COMMON_DIR)/$(COMMON_TOP).sv \
	     > $$dir/build.log 2>&1; then \
	  echo "FAIL build error, see $$dir/build.log" > $@; \
	elif [ -n "$(COMMON_RUN)" ]; then \
	  bash $(COMMON_RUN) $$dir/obj/sim $$dir "$(VRUN_ARGS) +verilator+seed+$(COMMON_SEED)" > $@; \
	else \
	  timeout $(COMMON_TIMEOUT) $$dir/obj/sim $(VRUN_ARGS) +verilator+seed+$(COMMON_SEED) \
	    +seed=$(COMMON_SEED) +vectors=$$dir > $$dir/run.log 2>&1; rc=$$?; \
	  if [ $$rc -eq 0 ] && grep -q '^TEST PASS' $$dir/run.log; then \
	    echo PASS > $@; \
	  else \
	    echo "FAIL exit $$rc: $$(grep -m1 -E 'ERROR|%Error|TEST FAIL' $$dir/run.log)" > $@; \
	  fi; \
	fi; \
	cat $@ | head -1 | sed 's/^/$*: /'
