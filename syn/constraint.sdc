# Clock and port constraints

# Clock of 332.8 MHz, in picoseconds
# The flow reads clk_period by name to pass the period to ABC.
set clk_period 3004.8
create_clock -name core_clock -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks core_clock]

# Port delays, separate maximum and minimum
set port_inputs [lsearch -inline -all -not -exact [all_inputs -no_clocks] [get_ports rst_n]]
set_input_delay -max [expr {$clk_period * 0.3}] -clock core_clock $port_inputs
set_input_delay -min [expr {$clk_period * 0.05}] -clock core_clock $port_inputs
set_output_delay -max [expr {$clk_period * 0.3}] -clock core_clock [all_outputs]
set_output_delay -min [expr {$clk_period * 0.05}] -clock core_clock [all_outputs]

# The asynchronous reset enters through the synchronizer, so only its release is timed there
set_false_path -from [get_ports rst_n]
