#!/usr/bin/env bash
# Usage: unit_timing.sh UNIT OUTDIR
# Synthesizes one unit of rtl/hfh_top.f alone with the flow's own synthesis step, as
# make pnr does, and reports slow-corner timing before placement. Environment: FLOW_HOME
# (the OpenROAD flow).
set -u

unit=${1:?usage: unit_timing.sh UNIT OUTDIR}
outdir=${2:?usage: unit_timing.sh UNIT OUTDIR}
flow=${FLOW_HOME:-/opt/orfs/flow}
nldm=$flow/platforms/asap7/lib/NLDM
repo=$(pwd)
sdc=$repo/syn/constraint.sdc
synth_limit=${SYNTH_LIMIT:-3600} # hfh_hold took 1,180 s and hfh_syn 902 s on a shared host
sta_limit=${STA_LIMIT:-3600} # hfh_syn took 159 s
export TMPDIR=/tmp

mkdir -p "$outdir"
outdir=$(cd "$outdir" && pwd)
report=$outdir/report.txt
rm -f "$report"

fail() {
  echo "unit-timing: FAIL $unit: $*" | tee -a "$report"
  exit 1
}

[ -f "$sdc" ] || fail "no $sdc"

# SYNTHESIS
# The flow's synthesis from syn/config.mk with UNIT set, so the unit gets the front end,
# ABC scripts, clock target, kept hierarchy and parameters (syn/units/<unit>.mk) of
# make synth and make pnr.
work=$outdir/flow
results=$work/results/asap7/$unit/base
stat=$work/reports/asap7/$unit/base/synth_stat.txt
start=$(date +%s)
timeout "$synth_limit" make -C "$flow" DESIGN_CONFIG="$repo/syn/config.mk" UNIT="$unit" \
  WORK_HOME="$work" NUM_CORES=1 synth > "$outdir/synth.log" 2>&1
rc=$?
synth_time=$(($(date +%s) - start))
[ "$rc" -ne 124 ] || fail "synthesis did not finish in $synth_limit s"
[ "$rc" -eq 0 ] || fail "flow synthesis exit $rc, see $outdir/synth.log"
[ -s "$results/1_synth.odb" ] || fail "no $results/1_synth.odb"
[ -s "$stat" ] || fail "no $stat"

# LIBRARIES
# The flow's slow-corner RVT standard cells and the macros of syn/config.mk.
cells=$(ls "$nldm"/asap7sc7p5t_*_RVT_SS_nldm_2*.lib* 2>/dev/null | tr '\n' ' ')
[ -n "$cells" ] || fail "no slow-corner RVT libraries in $nldm"
macros=$(sed -n 's/^export SYN_MACROS *= *//p' syn/config.mk)
[ -n "$macros" ] || fail "no SYN_MACROS in syn/config.mk"
macro_libs=""
for m in $macros; do
  [ -f "$nldm/$m.lib" ] || fail "no library for macro $m"
  macro_libs="$macro_libs $nldm/$m.lib"
done

# STATIC TIMING
# The clock, port delays and reset exception are those of syn/constraint.sdc. Plain
# repair_design inserts no buffer before placement here, so high-fanout nets, the reset
# among them, get gain-based buffering instead. The release of the reset is reported apart
# from the data paths: recovery is the setup check of a clear pin and removal its hold
# check, both at an ideal clock.
cat > "$outdir/sta.tcl" << EOF
foreach lib [list $cells $macro_libs] { read_liberty \$lib }
read_db $results/1_synth.odb
read_sdc $sdc

set macro_count 0
set macro_area 0.0
foreach inst [get_cells -hierarchical -filter "ref_name =~ fake*" *] {
  incr macro_count
  set macro_area [expr {\$macro_area + [get_property [get_lib_cells -of_objects \$inst] area]}]
}
puts "macros \$macro_count [format %.1f \$macro_area]"

set_max_fanout 16 [current_design]
repair_design -pre_placement -buffer_gain 4.0 -max_utilization 100

proc worst {group min_max} {
  set paths [find_timing_paths -path_delay \$min_max -path_group \$group -group_path_count 1]
  if {[llength \$paths] == 0} {
    return none
  }
  return [format %.1f [get_property [lindex \$paths 0] slack]]
}
puts "worst setup [worst core_clock max]"
puts "worst recovery [worst asynchronous max]"
puts "worst removal [worst asynchronous min]"
puts "worst hold [worst core_clock min]"
report_tns -max -digits 1
report_checks -path_delay max -path_group core_clock -group_path_count 3 -fields {fanout} -digits 1
report_checks -path_delay max -path_group core_clock -group_path_count 20 -endpoint_path_count 1 -format end
report_checks -path_delay max -path_group asynchronous -group_path_count 5 -endpoint_path_count 1 -format end
report_checks -path_delay min -path_group asynchronous -group_path_count 5 -endpoint_path_count 1 -format end
report_checks -path_delay min -path_group asynchronous -group_path_count 1 -fields {fanout} -digits 1
EOF
start=$(date +%s)
timeout "$sta_limit" openroad -exit -no_init "$outdir/sta.tcl" > "$outdir/sta.log" 2>&1
rc=$?
sta_time=$(($(date +%s) - start))
[ "$rc" -ne 124 ] || fail "timing did not finish in $sta_limit s"
[ "$rc" -eq 0 ] || fail "openroad exit $rc, see $outdir/sta.log"

# REPORT
# Cells and area are the flow's synthesis statistics of the whole unit, macros included.
cell_count=$(awk '$NF == "cells" && $1 ~ /^[0-9]+$/ {n = $1} END {print n}' "$stat")
area=$(awk '/Chip area/ {a = $NF} END {print a}' "$stat")
macro_count=$(awk '/^macros / {print $2}' "$outdir/sta.log")
macro_area=$(awk '/^macros / {print $3}' "$outdir/sta.log")
slack=$(awk '/^worst setup / {print $3}' "$outdir/sta.log")
recovery=$(awk '/^worst recovery / {print $3}' "$outdir/sta.log")
removal=$(awk '/^worst removal / {print $3}' "$outdir/sta.log")
hold=$(awk '/^worst hold / {print $3}' "$outdir/sta.log")
tns=$(awk '/^tns max/ {print $NF}' "$outdir/sta.log")
[ -n "$cell_count" ] || fail "no cell count in $stat"
[ -n "$area" ] || fail "no area in $stat"
for figure in slack recovery removal hold tns macro_count macro_area; do
  [ -n "${!figure}" ] || fail "no $figure in $outdir/sta.log"
done
[ "$slack" != none ] || fail "no constrained data path in $outdir/sta.log"
grep -q '^Startpoint' "$outdir/sta.log" || fail "no worst path in $outdir/sta.log"

# Logic depth counts the cells of the worst setup path, without the flop it starts from
# and without the buffers that repair_design added.
depth=$(awk '/^Startpoint/ {n++} n == 1 && /^ *[0-9]+ +-?[0-9.]+ +-?[0-9.]+ [v^] / && $5 !~ /^gain/ {d++}
  END {print d - 1}' "$outdir/sta.log")
ends=$(awk '/^Startpoint:/ && !s {s = $2} /^Endpoint:/ && !e {e = $2} END {print s " -> " e}' \
  "$outdir/sta.log")
{
  echo "unit          $unit"
  echo "worst_path    $ends"
  echo "cells         $cell_count"
  echo "area_um2      $area"
  echo "macros        $macro_count, $macro_area um2"
  echo "worst_slack   $slack ps"
  echo "tns           $tns ps"
  echo "recovery      $recovery ps"
  echo "removal       $removal ps"
  echo "hold          $hold ps"
  echo "logic_depth   $depth"
  echo "synth_s       $synth_time"
  echo "sta_s         $sta_time"
  echo
  sed -n '/^Startpoint/,$p' "$outdir/sta.log"
} > "$report"
echo "unit-timing: $unit cells $cell_count area $area slack $slack ps tns $tns ps" \
  "recovery $recovery ps removal $removal ps hold $hold ps depth $depth"
