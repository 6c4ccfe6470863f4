# RECEIVER UNIT TESTS

RX_TESTS   := rx_frames rx_errors rx_radio rx_reset rx_random rx_random_r rx_oversize rx_oversize_r \
              rx_seq_width rx_seq_width_r
RX_BUILD   := $(BUILD)/rx
RX_DIR     := dv/unit/rx
RX_RTL     := rtl/common/hfh_crc16_ccitt_8.v $(sort $(wildcard rtl/rx/*.v))
RX_SEED    := 20240611
RX_TIMEOUT := 300

TESTS += $(RX_TESTS)

$(RX_BUILD)/obj/sim: $(RX_RTL) dv/checkers/hfh_rx_chk.sv $(RX_DIR)/tb_rx.sv rtl/include/hfh_defs.vh \
    $(RX_DIR)/unit.mk
	@mkdir -p $(RX_BUILD)
	@rm -f $@
	-@$(VERILATOR) $(VFLAGS_SIM) --top-module tb_rx --Mdir $(RX_BUILD)/obj -o sim \
	  $(RX_RTL) dv/checkers/hfh_rx_chk.sv $(RX_DIR)/tb_rx.sv > $(RX_BUILD)/build.log 2>&1

# The testbench build may fail; each test then reports it instead of stopping make.
$(addprefix $(RES)/,$(addsuffix .res,$(RX_TESTS))): $(RES)/%.res: $(RX_BUILD)/obj/sim $(RX_DIR)/gen.py
	@dir=$(RX_BUILD)/$*; rm -rf $$dir; mkdir -p $$dir $(RES); \
	if [ ! -x $(RX_BUILD)/obj/sim ]; then \
	  echo "FAIL build error, see $(RX_BUILD)/build.log" > $@; \
	elif ! $(PYTHON) $(RX_DIR)/gen.py --test $* --out $$dir --seed $(RX_SEED) > $$dir/gen.log 2>&1; then \
	  echo "FAIL vector generation, see $$dir/gen.log" > $@; \
	else \
	  timeout $(RX_TIMEOUT) $(RX_BUILD)/obj/sim $(VRUN_ARGS) +verilator+seed+$(RX_SEED) +dir=$$dir \
	    $$(cat $$dir/plusargs.txt) > $$dir/run.log 2>&1; rc=$$?; \
	  if [ $$rc -eq 0 ] && grep -q '^TEST PASS' $$dir/run.log && ! grep -q '%Error' $$dir/run.log; then \
	    echo PASS > $@; \
	  else \
	    echo "FAIL exit $$rc: $$(grep -m1 -E 'ERROR|%Error|TEST FAIL' $$dir/run.log)" > $@; \
	  fi; \
	fi
