# CLOCK
set clk_period 2778
create_clock -name core_clock -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks core_clock]

# PORTS
# The MACs, the sink and the APB master are registered on the same clock, so each side
# gets a fifth of the period for its own logic and wiring. In a unit run rst_n is the
# synchronized reset, driven by the synchronizer's flop on the same clock, so it is timed
# like any other input and its release gets recovery and removal checks at every flop it
# clears.
#
# Every input path starts at a flop on the same clock tree, so input delays are taken from
# the clock pin of a flop of the design, whose latency after clock tree synthesis stands
# for the launching flop's (from the ideal edge every input would need 160 to 250 ps of
# hold buffering). The earliest input change is a flop's clock-to-output delay, at least
# 32 ps at the fast corner (DFFHQNx1, the fastest flop of the library), so the minimum
# input delay is 30 ps.
set data_inputs [all_inputs -no_clocks]
set launch_pin [lindex [all_registers -clock_pins] 0]
if {$launch_pin eq ""} {
  error "syn/constraint.sdc: no flop clock pin to take the input delays from"
}
set_input_delay -max [expr $clk_period * 0.2] -clock core_clock -reference_pin $launch_pin $data_inputs
set_input_delay -min 30 -clock core_clock -reference_pin $launch_pin $data_inputs
set_output_delay -max [expr $clk_period * 0.2] -clock core_clock [all_outputs]
set_output_delay -min 0 -clock core_clock [all_outputs]

# RESET SYNCHRONIZER
# At hfh_top rst_n reaches only the two flops of hfh_rst_sync, whose release is
# asynchronous to the clock by design and settles in the second stage. Only their clear
# pins are excluded, and a netlist in which they cannot be found fails here.
if {[current_design] eq "hfh_top"} {
  set sync_pins {}
  foreach pattern {u_rst_sync/* u_rst_sync.*} {
    foreach cell [get_cells -quiet $pattern] {
      foreach pin [get_pins -quiet -of_objects $cell -filter "direction == input"] {
        if {[string match *RESET* [get_property $pin lib_pin_name]]} {
          lappend sync_pins $pin
        }
      }
    }
  }
  if {[llength $sync_pins] == 0} {
    error "syn/constraint.sdc: no clear pin of the reset synchronizer u_rst_sync"
  }
  set_false_path -from [get_ports rst_n] -to $sync_pins
}
