# The flow's synthesis script with one change: the modules listed in SYNTH_ABC_MAP_ONLY
# are mapped by ABC without its choice computation (dch). On the 64-channel state tables
# dch took more than ten minutes and 3 GB per module, and the other modules keep it.
set flow_script $::env(SCRIPTS_DIR)/synth.tcl
set fp [open $flow_script r]
set text [read $fp]
close $fp

set call {log_cmd abc {*}$abc_args}
if { [string first $call $text] < 0 } {
  error "syn/synth.tcl: no ABC call in $flow_script"
}
set text [string map [list $call {hfh_abc $abc_args}] $text]

proc hfh_abc { abc_args } {
  set patterns [list]
  foreach module $::env(SYNTH_ABC_MAP_ONLY) {
    lappend patterns "${module}*"
  }
  set index [lsearch -exact $abc_args -script]
  if { $index < 0 } {
    error "syn/synth.tcl: no -script in the ABC arguments"
  }
  set map_args [lreplace $abc_args [expr { $index + 1 }] [expr { $index + 1 }] \
    $::env(SYN_ROOT)/abc_map.script]

  log_cmd abc {*}$map_args {*}$patterns
  set rest [list *]
  foreach pattern $patterns {
    lappend rest $pattern %d
  }
  log_cmd abc {*}$abc_args {*}$rest
}

eval $text
