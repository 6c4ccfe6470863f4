#!/usr/bin/env bash
# Usage: unit_timing.sh UNIT OUTDIR
# Synthesizes one unit of rtl/hfh_top.f alone for ASAP7 and reports slow-corner setup
# timing on data pins, before placement. Environment: FLOW_HOME (the OpenROAD flow).
set -u

unit=${1:?usage: unit_timing.sh UNIT OUTDIR}
outdir=${2:?usage: unit_timing.sh UNIT OUTDIR}
flow=${FLOW_HOME:-/opt/orfs/flow}
nldm=$flow/platforms/asap7/lib/NLDM
sdc=$(pwd)/syn/constraint.sdc
synth_limit=${SYNTH_LIMIT:-3600} # hfh_syn took 1,491 s and hfh_hold 1,254 s on a shared host
sta_limit=${STA_LIMIT:-3600} # hfh_hold took 1,755 s
report=$outdir/report.txt
export TMPDIR=/tmp

fail() {
  echo "unit-timing: FAIL $unit: $*" | tee -a "$report"
  exit 1
}

mkdir -p "$outdir/lib"
rm -f "$report"

# CONSTRAINTS
# The clock period comes from the flow's SDC, read the way the flow reads it, and so does
# the list of cells the platform keeps out of the mapping.
[ -f "$sdc" ] || fail "no $sdc"
period=$(sed -nE 's/^set\s+clk_period\s+(\S+).*/\1/p' "$sdc" | head -1)
[ -n "$period" ] || fail "no clk_period in $sdc"
dont_use=$(sed -nE 's/^export DONT_USE_CELLS *\+?= *//p' "$flow/platforms/asap7/config.mk" | tr '\n' ' ')
[ -n "$dont_use" ] || fail "no DONT_USE_CELLS in $flow/platforms/asap7/config.mk"
dont_use_args=""
for cell in $dont_use; do dont_use_args="$dont_use_args -dont_use $cell"; done

# LIBRARIES
# The flow's SS RVT standard cells, unpacked once, and the macros of syn/config.mk.
cells=""
for group in SIMPLE AO OA INVBUF; do
  packed=$(ls "$nldm"/asap7sc7p5t_${group}_RVT_SS_nldm_2*.lib.gz 2>/dev/null | head -1)
  [ -n "$packed" ] || fail "no $group library in $nldm"
  lib=$outdir/lib/$(basename "$packed" .gz)
  [ -s "$lib" ] || gunzip -c "$packed" > "$lib" || fail "cannot unpack $packed"
  cells="$cells $lib"
done
seq=$(ls "$nldm"/asap7sc7p5t_SEQ_RVT_SS_nldm_2*.lib 2>/dev/null | head -1)
[ -n "$seq" ] || fail "no SEQ library in $nldm"
macros=$(sed -n 's/^export SYN_MACROS *= *//p' syn/config.mk)
[ -n "$macros" ] || fail "no SYN_MACROS in syn/config.mk"
macro_libs=""
blackboxes=""
for m in $macros; do
  [ -f "$nldm/$m.lib" ] || fail "no library for macro $m"
  macro_libs="$macro_libs $nldm/$m.lib"
  blackboxes="$blackboxes --blackboxed-module $m"
done
files=$(bash scripts/filelist.sh rtl/hfh_top.f | tr '\n' ' ')
liberty_args=""
for lib in $cells; do liberty_args="$liberty_args -liberty $lib"; done

# SYNTHESIS
# Cells are renamed after the registers they drive, so the report names the path ends. The
# flow's cells that must not be used are kept out of the mapping here too.
{
  for lib in $macro_libs; do echo "read_liberty -lib $lib"; done
  echo "read_slang -D HFH_ASAP7_MACROS -D SYNTHESIS -I rtl/include $files --top $unit --ignore-assertions $blackboxes"
  echo "setattr -unset init"
  echo "synth -top $unit -flatten"
  echo "rename -wire"
  echo "dfflibmap -liberty $seq"
  echo "abc -D $period $liberty_args $dont_use_args"
  echo "opt_clean"
  echo "hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L"
  echo "tee -o $outdir/stat.txt stat $liberty_args -liberty $seq"
  echo "write_verilog -noattr $outdir/netlist.v"
} > "$outdir/synth.ys"
start=$(date +%s)
timeout "$synth_limit" yosys -q -l "$outdir/yosys.log" -s "$outdir/synth.ys" > "$outdir/yosys.out" 2>&1
rc=$?
synth_time=$(($(date +%s) - start))
[ "$rc" -ne 124 ] || fail "synthesis did not finish in $synth_limit s"
[ "$rc" -eq 0 ] || fail "yosys exit $rc, see $outdir/yosys.log"
[ -s "$outdir/netlist.v" ] || fail "no netlist"

# STATIC TIMING
# The clock, port delays and reset exception are those of syn/constraint.sdc. Plain
# repair_design inserts no buffer before placement here, so high-fanout nets get gain-based
# buffering instead.
lef=$flow/platforms/asap7/lef
macro_lefs=""
for m in $macros; do macro_lefs="$macro_lefs $lef/$m.lef"; done
cat > "$outdir/sta.tcl" << EOF
read_lef $lef/asap7_tech_1x_201209.lef
read_lef $lef/asap7sc7p5t_28_R_1x_220121a.lef
foreach m [list $macro_lefs] { read_lef \$m }
foreach lib [list $cells $seq $macro_libs] { read_liberty \$lib }
read_verilog $outdir/netlist.v
link_design $unit
read_sdc $sdc
set_max_fanout 16 [current_design]
repair_design -pre_placement -buffer_gain 4.0 -max_utilization 100
report_worst_slack -max -digits 1
report_tns -max -digits 1
report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 -format end
report_checks -path_delay max -group_path_count 3 -fields {fanout} -digits 1
EOF
start=$(date +%s)
timeout "$sta_limit" openroad -exit -no_init "$outdir/sta.tcl" > "$outdir/sta.log" 2>&1
rc=$?
sta_time=$(($(date +%s) - start))
[ "$rc" -ne 124 ] || fail "timing did not finish in $sta_limit s"
[ "$rc" -eq 0 ] || fail "openroad exit $rc, see $outdir/sta.log"

# REPORT
cell_count=$(awk '$NF == "cells" && $1 ~ /^[0-9]+$/ {n = $1} END {print n}' "$outdir/stat.txt")
area=$(awk '/Chip area/ {a = $NF} END {print a}' "$outdir/stat.txt")
slack=$(awk '/^worst slack max/ {print $NF}' "$outdir/sta.log")
tns=$(awk '/^tns max/ {print $NF}' "$outdir/sta.log")
[ -n "$cell_count" ] || fail "no cell count in $outdir/stat.txt"
[ -n "$area" ] || fail "no area in $outdir/stat.txt"
[ -n "$slack" ] || fail "no worst slack in $outdir/sta.log"
[ -n "$tns" ] || fail "no TNS in $outdir/sta.log"
grep -q '^Startpoint' "$outdir/sta.log" || fail "no worst path in $outdir/sta.log"

# Logic depth counts the cells of the worst path, without the flop it starts from and
# without the buffers that repair_design added.
depth=$(awk '/^Startpoint/ {n++} n == 1 && /^ *[0-9]+ +-?[0-9.]+ +-?[0-9.]+ [v^] / && $5 !~ /^gain/ {d++}
  END {print d - 1}' "$outdir/sta.log")
ends=$(awk '/^Startpoint:/ && !s {s = $2} /^Endpoint:/ && !e {e = $2} END {print s " -> " e}' \
  "$outdir/sta.log")
{
  echo "unit          $unit"
  echo "worst_path    $ends"
  echo "cells         $cell_count"
  echo "area_um2      $area"
  echo "worst_slack   $slack ps"
  echo "tns           $tns ps"
  echo "logic_depth   $depth"
  echo "synth_s       $synth_time"
  echo "sta_s         $sta_time"
  echo
  sed -n '/^Endpoint/,$p' "$outdir/sta.log"
} > "$report"
echo "unit-timing: $unit cells $cell_count area $area slack $slack ps tns $tns ps depth $depth"
