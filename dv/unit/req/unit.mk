# Designer smoke tests of hfh_gap and hfh_req together

REQ_DIR   := $(BUILD)/req
REQ_BIN   := $(REQ_DIR)/obj/Vtb_req
REQ_RTL   := rtl/common/hfh_fifo.v rtl/common/hfh_ram_1r1w.v rtl/gap/hfh_gap_pick.v \
             rtl/gap/hfh_gap_port.v rtl/gap/hfh_gap_event.v rtl/gap/hfh_gap_scan.v \
             rtl/gap/hfh_gap_delay.v rtl/gap/hfh_gap_force.v \
             rtl/gap/hfh_gap.v rtl/req/hfh_req_table.v rtl/req/hfh_req.v
REQ_DV    := dv/checkers/hfh_axis_chk.sv dv/checkers/hfh_fifo_chk.sv dv/checkers/hfh_ram_chk.sv \
             dv/checkers/hfh_gap_chk.sv \
             dv/checkers/hfh_req_chk.sv dv/unit/req/tb_req.sv
REQ_TESTS := req_retries req_replies req_policy req_force req_rate req_load req_reset req_latency

TESTS += $(REQ_TESTS)

# A build failure leaves no binary, and every test then writes FAIL.
$(REQ_DIR)/build.stamp: $(REQ_RTL) $(REQ_DV) rtl/include/hfh_defs.vh rtl/include/hfh_regs.vh \
                        rtl/include/hfh_gap_defs.vh dv/unit/req/unit.mk
	@mkdir -p $(REQ_DIR)
	@rm -f $(REQ_BIN)
	@$(VERILATOR) $(VFLAGS_SIM) --top-module tb_req -Mdir $(REQ_DIR)/obj -o Vtb_req \
	  $(REQ_RTL) $(REQ_DV) > $(REQ_DIR)/build.log 2>&1 || echo "req: build failed, see $(REQ_DIR)/build.log"
	@touch $@

$(addprefix $(RES)/,$(addsuffix .res,$(REQ_TESTS))): $(RES)/%.res: $(REQ_DIR)/build.stamp
	@mkdir -p $(RES)
	@rm -f $@ $(REQ_DIR)/$*.res $(REQ_DIR)/$*.latency
	@if [ ! -x $(REQ_BIN) ]; then \
	  echo "FAIL build error (see $(REQ_DIR)/build.log)" > $@; \
	else \
	  timeout 600 $(REQ_BIN) $(VRUN_ARGS) +test=$* +seed=1 +res=$(REQ_DIR)/$*.res \
	    +latency=$(REQ_DIR)/$*.latency > $(REQ_DIR)/$*.log 2>&1; \
	  rc=$$?; \
	  if [ $$rc -ne 0 ]; then echo "FAIL simulation exit $$rc (see $(REQ_DIR)/$*.log)" > $@; \
	  elif [ ! -s $(REQ_DIR)/$*.res ]; then echo "FAIL no verdict (see $(REQ_DIR)/$*.log)" > $@; \
	  else cp $(REQ_DIR)/$*.res $@; fi; \
	fi
	@echo "$*: $$(head -n 1 $@)"

# REQUEST LATENCY
# Largest number of cycles from a request decision of hfh_gap to the first beat of its
# frame, over every first request of req_latency, against the 32-cycle target.
.PHONY: req-latency
req-latency: $(RES)/req_latency.res
	@verdict=$$(head -n 1 $<); \
	figure=$$(awk '$$1 == "max" && $$2 ~ /^[0-9]+$$/ { print $$2 }' $(REQ_DIR)/req_latency.latency 2>/dev/null); \
	last=$$(awk '$$1 == "last" { print $$2 }' $(REQ_DIR)/req_latency.latency 2>/dev/null); \
	samples=$$(awk '$$1 == "samples" { print $$2 }' $(REQ_DIR)/req_latency.latency 2>/dev/null); \
	if [ -z "$$figure" ]; then \
		echo "req-latency: FAIL, no figure ($$verdict)"; exit 1; \
	elif [ "$$figure" -le 32 ] && [ "$$verdict" = PASS ]; then \
		echo "req-latency: maximum $$figure cycles to the first beat ($$last to the last beat) over $$samples requests, target 32, met"; \
	else \
		echo "req-latency: maximum $$figure cycles to the first beat over $$samples requests, target 32, MISSED ($$verdict)"; exit 1; \
	fi
