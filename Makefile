# Hecho-FH feed handler IP

SHELL        := /bin/bash
BUILD        ?= build
RES          := $(BUILD)/results
VERILATOR    ?= verilator
PYTHON       ?= python3
JOBS         ?= $(shell nproc)
export TMPDIR ?= /tmp

# Shipped builds
TOP_F        := rtl/hfh_top.f

# COVERAGE=1 builds every simulation with line, branch and cover-point coverage, and every
# test run writes $(BUILD)/coverage/<test>.dat for make coverage.
COVERAGE     ?= 1
COV_DIR      := $(abspath $(BUILD))/coverage
VFLAGS_COV   := $(if $(filter 1,$(COVERAGE)),--coverage-line --coverage-user dv/coverage_off.vlt)

# C++ optimization of the evaluation code. Constructors and coverage registration run once,
# so they are compiled at -O0.
SIM_OPT      ?= -O1
VFLAGS_OPT   := -MAKEFLAGS "OPT_FAST=$(SIM_OPT) OPT_SLOW=-O0 OPT_GLOBAL=-O1"

# Common simulation flags: assertions on, random initial state, no -march=native. With -j,
# Verilator would otherwise join the C++ files into one per job, so a copy of the tree with
# one changed module would recompile everything instead of taking the rest from ccache.
VFLAGS_SIM   := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
                --x-assign unique --x-initial unique -O2 --output-groups 0 \
                $(VFLAGS_COV) $(VFLAGS_OPT) -Irtl/include -Idv/checkers
VRUN_ARGS     = +verilator+rand+reset+2 \
                $(if $(filter 1,$(COVERAGE)),+verilator+coverage+file+$(COV_DIR)/$(basename $(notdir $@)).dat)

# Tests that simulate no RTL and write no coverage data
COVERAGE_NONE := fec_selftest tlm_selftest top_server_model
COVERAGE_EXCLUDE := dv/coverage_exclusions.tsv

# CCACHE
# Copies of the tree in other folders share one cache. A missing ccache only costs time.
ifneq ($(shell command -v ccache 2>/dev/null),)
export OBJCACHE          := ccache
export CCACHE_DIR        ?= $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR    ?= $(CURDIR)
export CCACHE_NOHASHDIR  := 1
export CCACHE_SLOPPINESS := pch_defines,time_macros,include_file_mtime,include_file_ctime
export CCACHE_MAXSIZE    ?= 20G
endif

# A change of the simulation flags rebuilds every testbench.
SIM_FLAGS    := $(BUILD)/sim_flags.txt
$(shell mkdir -p $(BUILD) $(COV_DIR); \
  echo '$(VFLAGS_SIM)' | cmp -s - $(SIM_FLAGS) || echo '$(VFLAGS_SIM)' > $(SIM_FLAGS))

TESTS        :=

.PHONY: all lint test elab model mutants clean help latency synth timing unit-timing formal \
        formal-prove formal-cover coverage

all: lint test elab

help:
	@echo "make lint | test | coverage | elab | latency | model | mutants | clean"

# Units and top add their tests here.
-include $(sort $(wildcard dv/unit/*/unit.mk))
-include dv/top/top.mk

# LINT
lint:
	$(PYTHON) scripts/gen_gf_tables.py --check
	$(PYTHON) scripts/check_regs.py
	bash scripts/lint.sh $(TOP_F)

# ELAB
elab:
	bash scripts/elab.sh $(TOP_F) $(BUILD)/elab

# TEST
# make starts its goals in the order given. The testbench builds go first, the top level's
# ahead of the rest, then the top-level cases with the longest first, and the unit tests
# last, so that their short runs fill the end of the step on every core. A TESTS list given
# on the command line is run in its own order.
TEST_ORDER = $(if $(filter command line,$(origin TESTS)),$(TESTS), \
               $(filter $(TESTS),$(TOP_LONG_CASES)) \
               $(filter top_%,$(filter-out $(TOP_LONG_CASES),$(TESTS))) \
               $(filter-out top_%,$(TESTS)))
TEST_GOALS = $(if $(filter command line,$(origin TESTS)),, \
               $(TOP_STATUS) $(filter-out $(TOP_STATUS),$(SIM_BUILDS))) \
             $(addprefix $(RES)/,$(addsuffix .res,$(TEST_ORDER)))

test:
	@rm -rf $(RES) $(COV_DIR); mkdir -p $(RES) $(COV_DIR)
	@printf '%s\n' $(TESTS) > $(BUILD)/results.list
	-@$(MAKE) --no-print-directory -k -j$(JOBS) $(TEST_GOALS)
	@$(PYTHON) scripts/summary.py $(RES) $(BUILD)/results.list

# COVERAGE
# Merges the coverage data of the last make test and reports lines, branches and cover
# points of rtl/ per unit. Without data from make test it runs make test first.
coverage:
	@test "$(COVERAGE)" = 1 || { echo "coverage: FAIL, needs COVERAGE=1"; exit 1; }
	@test -f $(BUILD)/results.list || $(MAKE) --no-print-directory test || true
	$(PYTHON) scripts/coverage.py --dir $(COV_DIR) --tests $(BUILD)/results.list --results $(RES) \
	  --no-data "$(COVERAGE_NONE)" --exclusions $(COVERAGE_EXCLUDE) --top $(TOP_BUILD)

# Every testbench build follows the simulation flags.
SIM_BUILDS := $(ARB_BUILD)/build.status $(ARB_FIX_BUILD)/build.status $(ARB_SMOKE_BUILD)/build.status \
              $(CSR_DIR)/build.stamp $(ERA_BUILD)/build.stamp $(FIX_BUILD)/build.stamp \
              $(FEC_BUILD)/build.stamp $(FIX_SMOKE_BUILD)/build.status $(FEC_SMOKE_BUILD)/build.status \
              $(GAP_BUILD)/build.status $(HOLD_BUILD)/build.status $(HOLD_SMOKE_BUILD)/build.status \
              $(KES_BUILD)/build.stamp $(KES_ERA_BUILD)/build.stamp $(MSG_BUILD)/build.stamp \
              $(REQ_DIR)/build.stamp $(RX_BUILD)/obj/sim $(SYN_BUILD)/build.stamp \
              $(SYN_SMOKE_BUILD)/build.status $(SYN_SMOKE_BUILD)/macro.status $(TOP_STATUS)
$(filter $(BUILD)/%,$(SIM_BUILDS)): $(SIM_FLAGS)

# SYNTH
# The stock OpenROAD flow synthesizes the full design for ASAP7 and reports timing at the slow corner.
FLOW_HOME ?= /opt/orfs/flow
synth:
	$(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(abspath $(BUILD))/syn \
	  NUM_CORES=$(JOBS) synth-report

# PNR
# One unit of rtl/hfh_top.f laid out alone by the stock flow, from syn/config.mk with
# syn/units/$(UNIT).mk and syn/constraint.sdc, under $(BUILD)/pnr/$(UNIT). The run ends
# with the unit's row of the layout table and fails if a net is unrouted, the router left
# a DRC violation, or a setup or hold slack is negative at WC or BC.
PNR_DIR      = $(abspath $(BUILD))/pnr
PNR_CORES   ?= 4
.PHONY: pnr layout-table
pnr:
	@test -n "$(UNIT)" || { echo "pnr: set UNIT to a module with a file in syn/units"; exit 1; }
	@test -f syn/units/$(UNIT).mk || { echo "pnr: no syn/units/$(UNIT).mk"; exit 1; }
	nice -n 10 $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(abspath syn/config.mk) UNIT=$(UNIT) \
	  WORK_HOME=$(PNR_DIR)/$(UNIT) NUM_CORES=$(PNR_CORES) finish
	$(PYTHON) scripts/layout_table.py --check $(PNR_DIR)/$(UNIT)

# Every unit with a run under $(BUILD)/pnr
layout-table:
	$(PYTHON) scripts/layout_table.py $(PNR_DIR)

# UNIT TIMING
# One unit synthesized alone by the flow's synthesis step, with slow-corner setup, recovery
# and removal timing before placement. The report goes to
# $(BUILD)/unit_timing/$(UNIT)/report.txt.
unit-timing:
	@test -n "$(UNIT)" || { echo "unit-timing: set UNIT to a module of rtl/hfh_top.f"; exit 1; }
	FLOW_HOME=$(FLOW_HOME) bash syn/unit_timing.sh $(UNIT) $(BUILD)/unit_timing/$(UNIT)

# TIMING
# Slow-corner setup timing of the make synth netlist on data pins, before placement, with
# the worst path of every unit. The report goes to $(BUILD)/syn/timing.rpt.
SYN_RESULTS  = $(abspath $(BUILD))/syn/results/asap7/hfh_top/base
SYN_MACROS   = $(shell sed -n 's/^export SYN_MACROS *= *//p' syn/config.mk)
timing:
	@test -f $(SYN_RESULTS)/1_synth.odb || { echo "timing: no netlist, run make synth first"; exit 1; }
	LIB_DIR=$(FLOW_HOME)/platforms/asap7/lib/NLDM \
	  MACRO_LIBS="$(foreach m,$(SYN_MACROS),$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(m).lib)" \
	  ODB=$(SYN_RESULTS)/1_synth.odb SDC=$(SYN_RESULTS)/1_synth.sdc \
	  REPORT=$(abspath $(BUILD))/syn/timing.rpt openroad -exit -no_init syn/timing.tcl
	@awk '/^max_delay/ {exit} {print}' $(abspath $(BUILD))/syn/timing.rpt

# FORMAL
# The arbiter's harness: abc pdr proves the assertions that close, and one bounded run
# checks the others and the covers (its depth is in the .sby file). The report catches an
# sby task that fails or stops, and names each cover's first step.
FORMAL_DIR    := $(abspath $(BUILD))/formal
FORMAL_REPORT := python3 scripts/formal_report.py
FORMAL_COVERS := --covers dv/checkers/hfh_arb_prop_chk.sv --misses formal/arb/cover_misses.txt

formal:
	cd formal/arb && sby -f arb.sby -d $(FORMAL_DIR)/arb_prove prove || true
	cd formal/arb && sby -f arb.sby -d $(FORMAL_DIR)/arb_bmc bmc || true
	$(FORMAL_REPORT) prove $(FORMAL_DIR)/arb_prove
	$(FORMAL_REPORT) bmc $(FORMAL_DIR)/arb_bmc $(FORMAL_COVERS)

# Outside CI: abc pdr on every assertion for up to an hour, and cover traces from smtbmc.
formal-prove:
	cd formal/arb && sby -f arb.sby -d $(FORMAL_DIR)/arb_all all || true
	$(FORMAL_REPORT) prove $(FORMAL_DIR)/arb_all --allow-undecided

formal-cover:
	cd formal/arb && sby -f arb.sby -d $(FORMAL_DIR)/arb_cover cover || true
	$(FORMAL_REPORT) cover $(FORMAL_DIR)/arb_cover $(FORMAL_COVERS)

# MODEL
model:
	bash scripts/model.sh $(BUILD)/model

# MUTANTS
# Units whose own tests pass; their rows of dv/mutants/mutants.tsv run in CI. The copies
# build with the simulation flags of make test, so after make test they reuse its compiler
# cache and its verdicts of the catching tests. Run alone, it runs the catching tests first.
# The copies start in the order of this list, the largest testbenches first.
MUTANT_UNITS ?= arb,hold,fix,kes,syn,era,gap,csr,req,msg,rx,common
mutants:
	$(PYTHON) scripts/mutants.py run --units $(MUTANT_UNITS) --build $(abspath $(BUILD))/mutants \
	  --tree-build $(BUILD) --make-vars "COVERAGE=$(COVERAGE) SIM_OPT=$(SIM_OPT)" \
	  --jobs $(JOBS)

# Equivalence proofs of the mutants listed in dv/mutants/equivalent.tsv, outside CI
mutants-prove:
	tail -n +2 dv/mutants/equivalent.tsv | cut -f2 | while read -r cmd; do echo "$$cmd"; $$cmd || exit 1; done

clean:
	rm -rf $(BUILD)
