# TOP-LEVEL TESTS
TOP_BUILD         := $(BUILD)/top
TOP_SIM           := $(TOP_BUILD)/obj/Vtb_top
TOP_STATUS        := $(TOP_BUILD)/build.status
TOP_CASE_DIR      ?= dv/tests/cases
TOP_CASES         := $(sort $(basename $(notdir $(wildcard $(TOP_CASE_DIR)/*.yaml))))
TOP_LATENCY_CASES := $(sort $(basename $(notdir $(shell grep -l latency_max $(TOP_CASE_DIR)/*.yaml 2>/dev/null))))
TOP_TB_SOURCES    := dv/top/tb_top.sv $(sort $(wildcard dv/top/bfm/*.sv))
TOP_CHECKERS      := $(sort $(wildcard dv/checkers/*.sv))
TOP_DEPENDS       := $(TOP_TB_SOURCES) $(TOP_CHECKERS) dv/top/top.mk \
                     $(wildcard rtl/*.f rtl/*/*.f rtl/*/*.v rtl/*/*.sv rtl/include/*.vh \
                                dv/common_models/*.sv dv/common_models/*.f)

TESTS += $(addprefix top_,$(TOP_CASES))

.PHONY: top-build

top-build: $(TOP_STATUS)
	@cat $(TOP_STATUS)

# One build serves every case. A failed build is recorded, never raised, and every case
# then reports it as its verdict.
$(TOP_STATUS): $(TOP_DEPENDS)
	@mkdir -p $(TOP_BUILD)
	@rm -f $(TOP_SIM)
	@if [ ! -f $(TOP_F) ]; then \
		echo "FAIL build: $(TOP_F) is missing" > $@; \
	elif $(VERILATOR) $(VFLAGS_SIM) -f $(TOP_F) $(TOP_CHECKERS) $(TOP_TB_SOURCES) \
		--top-module tb_top -Mdir $(TOP_BUILD)/obj > $(TOP_BUILD)/build.log 2>&1; then \
		echo PASS > $@; \
	else \
		echo "FAIL build error, see $(TOP_BUILD)/build.log" > $@; \
	fi

$(RES)/top_%.res: $(TOP_CASE_DIR)/%.yaml $(TOP_STATUS)
	@mkdir -p $(RES)
	@bash scripts/run_case.sh $< $(TOP_BUILD)/$* $(TOP_STATUS) $(TOP_SIM) $@ $(VRUN_ARGS) \
		|| echo "FAIL run_case.sh exit $$?" > $@

# LATENCY
# Runs the cases that set latency_max and compares the largest per-byte latency with the
# 12-cycle target of the interface specification. A case without a figure fails.
latency: $(addprefix $(RES)/top_,$(addsuffix .res,$(TOP_LATENCY_CASES)))
	@worst=-1; missing=0; \
	if [ -z "$(TOP_LATENCY_CASES)" ]; then echo "no latency cases in $(TOP_CASE_DIR)"; missing=1; fi; \
	for name in $(TOP_LATENCY_CASES); do \
		verdict=$$(head -n 1 $(RES)/top_$$name.res); \
		figure=$$(awk '$$1 == "max" && $$2 ~ /^[0-9]+$$/ { print $$2 }' $(TOP_BUILD)/$$name/latency.txt 2>/dev/null); \
		if [ -z "$$figure" ]; then \
			missing=1; printf '  %-32s %8s  %s\n' "$$name" "none" "$$verdict"; \
		else \
			printf '  %-32s %8s  %s\n' "$$name" "$$figure" "$$verdict"; \
			if [ "$$figure" -gt "$$worst" ]; then worst=$$figure; fi; \
		fi; \
	done; \
	if [ "$$missing" -ne 0 ]; then \
		echo "latency: FAIL, a latency figure is missing"; exit 1; \
	elif [ "$$worst" -le 12 ]; then \
		echo "latency: maximum $$worst cycles per byte, target 12, met"; \
	else \
		echo "latency: maximum $$worst cycles per byte, target 12, MISSED"; exit 1; \
	fi
