# CLOCK
set clk_period 2778
create_clock -name core_clock -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks core_clock]

# PORTS
# The MACs, the sink and the APB master are registered on the same clock, so each side
# gets a fifth of the period for its own logic and wiring.
set data_inputs [all_inputs -no_clocks]
set_input_delay -max [expr $clk_period * 0.2] -clock core_clock $data_inputs
set_input_delay -min 0 -clock core_clock $data_inputs
set_output_delay -max [expr $clk_period * 0.2] -clock core_clock [all_outputs]
set_output_delay -min 0 -clock core_clock [all_outputs]

# The reset is synchronized inside before any flop uses its release.
set_false_path -from [get_ports rst_n]
