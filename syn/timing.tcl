# Slow-corner setup timing of the synthesized netlist on data pins, before placement.
# Environment: LIB_DIR, MACRO_LIBS, ODB, SDC, REPORT.

foreach lib [concat [glob $::env(LIB_DIR)/asap7sc7p5t_*_RVT_SS_nldm_2*.lib*] $::env(MACRO_LIBS)] {
  read_liberty $lib
}
read_db $::env(ODB)
read_sdc $::env(SDC)

# BUFFERING
# The synchronized reset, the datapath clear and the table write enables have thousands of
# loads and no buffer tree before placement. They get the gain-based buffering of
# make unit-timing, so the figures of both targets compare.
set_max_fanout 16 [current_design]
repair_design -pre_placement -buffer_gain 4.0 -max_utilization 100

# WHOLE DESIGN
set report $::env(REPORT)
report_worst_slack -max -digits 1 > $report
report_tns -max -digits 1 >> $report

# WORST PATH OF EVERY UNIT
# A unit is an instance of hfh_top, or of hfh_fec for the FEC units. Endpoints are the
# D pins of its flops and the input pins of its macros; the asynchronous set and reset
# pins are left out, so a unit's row is its worst setup path, not a recovery check.
proc unit_of {name} {
  set parts [lrange [split $name /] 0 end-1]
  if {[llength $parts] < 2} {
    return "top"
  }
  set first [lindex $parts 0]
  if {$first eq "u_fec" && [llength $parts] > 2} {
    return "u_fec/[lindex $parts 1]"
  }
  return $first
}

set ends [dict create]
foreach pin [all_registers -data_pins] {
  if {![string match */D [get_full_name $pin]]} {
    continue
  }
  dict lappend ends [unit_of [get_full_name $pin]] $pin
}
foreach inst [get_cells -hierarchical -filter "ref_name =~ fake*" *] {
  foreach pin [get_pins -of_objects $inst -filter "direction == input"] {
    dict lappend ends [unit_of [get_full_name $pin]] $pin
  }
}

set out [open $report a]
puts $out ""
puts $out "Worst path of every unit"
puts $out [format "%-16s %10s  %s" unit "slack (ps)" "startpoint -> endpoint"]
foreach unit [lsort [dict keys $ends]] {
  set paths [find_timing_paths -path_delay max -to [dict get $ends $unit] -group_path_count 1]
  if {[llength $paths] == 0} {
    puts $out [format "%-16s %10s  %s" $unit none "no constrained path"]
    continue
  }
  set path [lindex $paths 0]
  set slack [format "%.1f" [get_property $path slack]]
  set from [get_full_name [get_property $path startpoint]]
  set to [get_full_name [get_property $path endpoint]]
  puts $out [format "%-16s %10s  %s -> %s" $unit $slack $from $to]
}
close $out

# WORST PATHS
report_checks -path_delay max -group_path_count 400 -endpoint_path_count 1 -format end >> $report
report_checks -path_delay max -group_path_count 5 -fields {fanout} -digits 1 >> $report
