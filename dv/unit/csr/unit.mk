# Register unit tests

CSR_DIR   := $(BUILD)/csr
CSR_BIN   := $(CSR_DIR)/obj/Vtb_csr
CSR_SRCS  := $(wildcard rtl/csr/*.v) rtl/include/hfh_defs.vh rtl/include/hfh_regs.vh \
             dv/checkers/hfh_csr_chk.sv dv/unit/csr/tb_csr.sv
CSR_TESTS := csr_regs csr_access csr_time csr_counters csr_irq csr_dp_reset \
             csr_chan_reset csr_hw_reset csr_random csr_stale csr_stale_write csr_meet

TESTS += $(CSR_TESTS)

# A build failure leaves no binary, and every test then writes FAIL.
$(CSR_DIR)/build.stamp: $(CSR_SRCS) dv/unit/csr/unit.mk
	@mkdir -p $(CSR_DIR)
	@rm -f $(CSR_BIN)
	@$(VERILATOR) $(VFLAGS_SIM) --top-module tb_csr -Mdir $(CSR_DIR)/obj -o Vtb_csr \
	  $(wildcard rtl/csr/*.v) dv/checkers/hfh_csr_chk.sv dv/unit/csr/tb_csr.sv \
	  > $(CSR_DIR)/build.log 2>&1 || echo "csr: build failed, see $(CSR_DIR)/build.log"
	@touch $@

$(addprefix $(RES)/,$(addsuffix .res,$(CSR_TESTS))): $(RES)/%.res: $(CSR_DIR)/build.stamp
	@mkdir -p $(RES)
	@rm -f $@ $(CSR_DIR)/$*.res
	@if [ ! -x $(CSR_BIN) ]; then \
	  echo "FAIL build error (see $(CSR_DIR)/build.log)" > $@; \
	else \
	  timeout 600 $(CSR_BIN) $(VRUN_ARGS) +test=$* +seed=1 +res=$(CSR_DIR)/$*.res > $(CSR_DIR)/$*.log 2>&1; \
	  rc=$$?; \
	  if [ $$rc -ne 0 ]; then echo "FAIL simulation exit $$rc (see $(CSR_DIR)/$*.log)" > $@; \
	  elif [ ! -s $(CSR_DIR)/$*.res ]; then echo "FAIL no verdict (see $(CSR_DIR)/$*.log)" > $@; \
	  else cp $(CSR_DIR)/$*.res $@; fi; \
	fi
	@echo "$*: $$(head -n 1 $@)"
