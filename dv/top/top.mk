# TOP-LEVEL TESTS
TOP_BUILD         := $(BUILD)/top
TOP_SIM           := $(TOP_BUILD)/obj/Vtb_top
TOP_STATUS        := $(TOP_BUILD)/build.status
TOP_CASE_DIR      ?= dv/tests/cases
TOP_CASES         := $(sort $(basename $(notdir $(wildcard $(TOP_CASE_DIR)/*.yaml))))
TOP_LATENCY_CASES := $(sort $(basename $(notdir $(shell grep -l '[{ ]latency_max' $(TOP_CASE_DIR)/*.yaml 2>/dev/null))))
TOP_REQUEST_CASES := $(sort $(basename $(notdir $(shell grep -l request_latency_max $(TOP_CASE_DIR)/*.yaml 2>/dev/null))))
TOP_TB_SOURCES    := dv/top/tb_top.sv $(sort $(wildcard dv/top/bfm/*.sv))
TOP_CHECKERS      := $(sort $(wildcard dv/checkers/*.sv))
TOP_F_LISTS       := $(TOP_F) $(shell sed -n 's/^-f  *//p' $(TOP_F) 2>/dev/null)
TOP_DEPENDS       := $(TOP_TB_SOURCES) $(TOP_CHECKERS) dv/top/top.mk $(TOP_F_LISTS) \
                     $(wildcard rtl/*.f rtl/*/*.f rtl/*/*.v rtl/*/*.sv rtl/include/*.vh \
                                dv/common_models/*.sv dv/common_models/*.f)

TESTS += $(addprefix top_,$(TOP_CASES))

# The cases that simulate the most cycles, longest first. make test starts them ahead of the
# others so that no long case is left running alone at the end. make case-times lists the
# cases of the last run by simulation time.
TOP_LONG_CASES := $(addprefix top_,promote_held_first_pass heartbeat_span_copy promote_wake_radio promote_wake_higher \
    promote_fifth_segment first_divert_session_dp first_divert_session_chan \
    promote_lost_same_line shadow_offer_leak_skew shadow_offer_leak_sweep \
    shadow_offer_leak_check hold_overflow shadow_offer_leak_exact promote_store_full_two \
    chan_reset_inflight shadow_store_full_winner promote_store_full hold_store_full_head \
    release_divert_race session_drain_wake fec_random_2 hold_full_two_lines fec_random_1 \
    promote_two_untracked fec_holes_four_blocks fec_holes_two_channels)

# UNITS IN THE BUILD
# The stimulus and the checker follow the rules of the units that the file list builds:
# the ordering part of the hold unit and the gap unit change the ordering rules, the
# settings registers read back, and the request unit drives m_req. Lists named with -f
# are searched one level down.
TOP_FEATURES := $(strip \
    $(if $(shell grep -s -l 'rtl/hold/hfh_hold\.v' $(TOP_F_LISTS)),hold) \
    $(if $(shell grep -s -l 'hfh_gap' $(TOP_F_LISTS)),gap) \
    $(if $(shell grep -s -l 'hfh_req' $(TOP_F_LISTS)),req) \
    $(if $(shell grep -s -l 'hfh_csr_settings' $(TOP_F_LISTS)),settings) \
    $(if $(shell grep -s -l 'hfh_fec' $(TOP_F_LISTS)),fec))
export HFH_FEATURES := $(TOP_FEATURES)
# The request-latency probe needs the gap unit's instance path inside hfh_top, so it is
# compiled only when that path is given.
# TOP_GAP_DECIDE=0 leaves out the probe of the gap unit's internal decision signal, for a
# gap unit that does not have it yet.
TOP_GAP_PATH   ?= tb_top.u_dut.u_gap
TOP_GAP_DECIDE ?= 1
TOP_DEFINES    := $(if $(and $(filter gap,$(TOP_FEATURES)),$(TOP_GAP_PATH)), \
                      +define+HFH_TB_GAP_PROBE +define+HFH_TB_GAP_PATH=$(TOP_GAP_PATH) \
                      $(if $(filter 1,$(TOP_GAP_DECIDE)),+define+HFH_TB_GAP_DECIDE))

.PHONY: top-build

top-build: $(TOP_STATUS)
	@cat $(TOP_STATUS)
	@echo "units in the build: $(or $(TOP_FEATURES),none beyond the direct path)"

# One build serves every case. A failed build is recorded, never raised, and every case
# then reports it as its verdict. Every case waits for it, so its C++ compiles in parallel.
TOP_BUILD_JOBS ?= $(JOBS)
$(TOP_STATUS): $(TOP_DEPENDS)
	@mkdir -p $(TOP_BUILD)
	@rm -f $(TOP_SIM)
	@if [ ! -f $(TOP_F) ]; then \
		echo "FAIL build: $(TOP_F) is missing" > $@; \
	elif $(VERILATOR) $(VFLAGS_SIM) $(TOP_DEFINES) -f $(TOP_F) $(TOP_CHECKERS) $(TOP_TB_SOURCES) \
		--build-jobs $(TOP_BUILD_JOBS) --top-module tb_top -Mdir $(TOP_BUILD)/obj > $(TOP_BUILD)/build.log 2>&1; then \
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

# REQUEST LATENCY
# Runs the cases that set request_latency_max and compares the largest time from the gap
# unit's request decision to the request's first beat with the 32-cycle target. The
# decision is probed at TOP_GAP_PATH, so a build without the probe has no figure and fails.
.PHONY: request-latency

request-latency: $(addprefix $(RES)/top_,$(addsuffix .res,$(TOP_REQUEST_CASES)))
	@worst=-1; missing=0; \
	if [ -z "$(TOP_REQUEST_CASES)" ]; then echo "no request latency cases in $(TOP_CASE_DIR)"; missing=1; fi; \
	for name in $(TOP_REQUEST_CASES); do \
		verdict=$$(head -n 1 $(RES)/top_$$name.res); \
		figure=$$(awk '$$1 == "max" && $$2 ~ /^[0-9]+$$/ { print $$2 }' $(TOP_BUILD)/$$name/request_latency.txt 2>/dev/null); \
		count=$$(awk '$$1 == "samples" { print $$2 }' $(TOP_BUILD)/$$name/request_latency.txt 2>/dev/null); \
		if [ -z "$$figure" ]; then \
			missing=1; printf '  %-32s %8s  %s\n' "$$name" "none" "$$verdict"; \
		else \
			printf '  %-32s %8s  %s requests  %s\n' "$$name" "$$figure" "$$count" "$$verdict"; \
			if [ "$$figure" -gt "$$worst" ]; then worst=$$figure; fi; \
		fi; \
	done; \
	if [ "$$missing" -ne 0 ]; then \
		echo "request-latency: FAIL, a request latency figure is missing"; exit 1; \
	elif [ "$$worst" -le 32 ]; then \
		echo "request-latency: maximum $$worst cycles from decision to first beat, target 32, met"; \
	else \
		echo "request-latency: maximum $$worst cycles from decision to first beat, target 32, MISSED"; exit 1; \
	fi

# RECOVERY SERVER MODEL
# The server model and the request capture against known requests, on their own bench.
SERVER_BUILD   := $(BUILD)/server
SERVER_SOURCES := dv/top/server/tb_server.sv dv/top/bfm/hfh_tb_line.sv dv/top/bfm/hfh_tb_req.sv

TESTS += top_server_model

$(RES)/top_server_model.res: $(SERVER_SOURCES) dv/top/server/server_check.py dv/top/top.mk
	@mkdir -p $(SERVER_BUILD) $(RES)
	@rm -rf $(SERVER_BUILD)/run
	@if ! $(VERILATOR) --binary --timing -Wno-fatal -Wno-lint -Wno-style -O2 -CFLAGS "-O1" \
		$(SERVER_SOURCES) --top-module tb_top -Mdir $(SERVER_BUILD)/obj \
		> $(SERVER_BUILD)/build.log 2>&1; then \
		echo "FAIL build error, see $(SERVER_BUILD)/build.log" > $@; \
	elif timeout 600 $(PYTHON) dv/top/server/server_check.py --sim $(SERVER_BUILD)/obj/Vtb_top \
		--dir $(SERVER_BUILD)/run > $(SERVER_BUILD)/check.log 2>&1; then \
		echo PASS > $@; \
	else \
		echo "FAIL $$(tail -n 1 $(SERVER_BUILD)/check.log)" > $@; \
	fi

# CASE TIMES
# Top-level cases of the last run by the CPU seconds of their simulation, longest first,
# with the wall seconds of stimulus, simulation and check.
.PHONY: case-times

case-times:
	@ls $(TOP_BUILD)/*/times.txt > /dev/null 2>&1 || { echo "case-times: no times.txt under $(TOP_BUILD)"; exit 1; }
	@printf '%9s %8s %8s %8s  %s\n' "sim CPU" generate simulate check case
	@for name in $(TOP_CASES); do \
		[ -f $(TOP_BUILD)/$$name/times.txt ] || continue; \
		awk -v name=$$name '{ wall[$$1] = $$2; cpu[$$1] = $$3 + $$4 } \
			END { printf "%9.1f %8.1f %8.1f %8.1f  %s\n", cpu["simulate"], wall["generate"], \
			      wall["simulate"], wall["check"], name }' $(TOP_BUILD)/$$name/times.txt; \
	done | sort -n -r
