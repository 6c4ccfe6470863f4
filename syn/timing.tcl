# Slow-corner setup timing of the synthesized netlist on data pins, before placement.
# Environment: LIB_DIR, MACRO_LIBS, ODB, SDC, REPORT.

foreach lib [concat [glob $::env(LIB_DIR)/asap7sc7p5t_*_RVT_SS_nldm_2*.lib*] $::env(MACRO_LIBS)] {
  read_liberty $lib
}
read_db $::env(ODB)
read_sdc $::env(SDC)

# The synchronized reset and the datapath clear have tens of thousands of loads and no
# buffer tree before placement. Paths from the reset synchronizer are cut here and the
# other high-fanout nets are buffered, so the report shows the logic depth of the units.
set_false_path -from [get_cells -hierarchical *u_rst_sync*]
repair_design -max_utilization 100

set report $::env(REPORT)
report_worst_slack -max -digits 1 > $report
report_tns -max -digits 1 >> $report
report_checks -path_delay max -group_path_count 400 -endpoint_path_count 1 -format end >> $report
report_checks -path_delay max -group_path_count 5 -fields {fanout} -digits 1 >> $report
