export PLATFORM          = asap7
export DESIGN_NAME       = hfh_top
export DESIGN_NICKNAME   = hfh_top

export SYN_ROOT         := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
export REPO_ROOT        := $(abspath $(SYN_ROOT)/..)

export VERILOG_FILES     = $(shell cd $(REPO_ROOT) && bash scripts/filelist.sh rtl/hfh_top.f | sed 's|^|$(REPO_ROOT)/|')
export VERILOG_INCLUDE_DIRS = $(REPO_ROOT)/rtl/include
export VERILOG_DEFINES   = -DHFH_ASAP7_MACROS
export SDC_FILE          = $(SYN_ROOT)/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS        = -noabc
export SYNTH_HIERARCHICAL = 1
# ABC maps one kept module at a time. The modules below hold the 64-channel state tables of
# the arbiter and of hold, each a few hundred thousand two-input muxes, and are mapped
# without ABC's choice computation (syn/synth.tcl, syn/abc_map.script).
export SYNTH_SCRIPT      = $(SYN_ROOT)/synth.tcl
export SYNTH_ABC_MAP_ONLY = hfh_hold_segs hfh_arb_wb hfh_arb_table hfh_arb_state
# Small arrays are kept in flops: the position tables of hfh_syn (256 x 32) and the
# admission queues of hfh_hold (8,256 bits), so the flow's limit on inferred memories is
# raised to the largest of them.
export SYNTH_MEMORY_MAX_BITS = 8256

export SYN_MACROS        = fakeram7_256x256 fakeram7_64x256 fakeram_256x128 fakeram_256x64 fakeram7_2048x39 fakeregfile_128x64 fakeregfile_32x46 fakeregfile_64x64
export ADDITIONAL_LEFS   = $(foreach m,$(SYN_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS   = $(foreach m,$(SYN_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)

export CORNER            = WC
export CORNERS           = WC BC
export WC_LIB_FILES      = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES      = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export ADDER_MAP_FILE   :=
export MACRO_PLACE_HALO  = 2 2
export GDS_ALLOW_EMPTY   = fake.*

export CORE_UTILIZATION  = 40
export PLACE_DENSITY     = 0.55

# UNIT SELECTION
# With UNIT set (make pnr UNIT=<module>, make unit-timing UNIT=<module>), one module of
# rtl/hfh_top.f is the top, from the same sources, libraries, mapping and SDC. Its
# parameters and floorplan settings are in syn/units/<module>.mk, which make pnr requires.
ifneq ($(strip $(UNIT)),)
export DESIGN_NAME       = $(UNIT)
export DESIGN_NICKNAME   = $(UNIT)
export POST_FINAL_REPORT_TCL = $(SYN_ROOT)/pnr_report.tcl
-include $(SYN_ROOT)/units/$(UNIT).mk
export UNIT_TOP_PARAMS   = $(VERILOG_TOP_PARAMS)
endif
