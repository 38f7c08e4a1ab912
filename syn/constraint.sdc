# Clock and port constraints

# Clock of 332.8 MHz, in picoseconds
# The flow reads clk_period by name to pass the period to ABC.
set clk_period 3004.8
create_clock -name core_clock -period $clk_period [get_ports clk]

# Time the ports against a virtual clock with the clock tree delay
# The flops that drive and capture the ports sit behind a clock tree like the
# flops inside, so the port clock carries that tree's delay as source latency.
# Against the bare clock root, every input that reaches a flop directly failed
# hold by the tree delay (4,839 endpoints, worst -170.7 ps, in the first
# mnr_dma layout). Before the tree is built, core_clock carries the same delay
# as ideal latency.
# A small unit has a shallow tree, so syn/Makefile passes a smaller delay
# for it in PORT_CLOCK_DELAY. Its outputs would otherwise fail hold by the
# difference, and hold repair ran out of buffers in mnr_timebase.
set clk_tree_delay 250
if {[info exists ::env(PORT_CLOCK_DELAY)] && $::env(PORT_CLOCK_DELAY) ne ""} {
  set clk_tree_delay $::env(PORT_CLOCK_DELAY)
}
create_clock -name port_clock -period $clk_period
set_clock_latency -source $clk_tree_delay [get_clocks port_clock]
set_clock_latency $clk_tree_delay [get_clocks core_clock]
# Clock uncertainty, wider for setup than for hold
# Hold compares the launch and capture of one edge, so the period jitter that
# the setup figure covers does not enter it. With 50 ps on hold as well, every
# flop fed straight from another flop needed a hold buffer, and hold repair
# ran out of buffers in mnr_dma (4,664 endpoints) and mnr_rx_corr (5,232).
set_clock_uncertainty -setup 50 [get_clocks {core_clock port_clock}]
set_clock_uncertainty -hold 20 [get_clocks {core_clock port_clock}]

# Find the asynchronous reset input
# Only mnr_top and the synchronizer take the raw reset. In every other unit
# rst_n is the synchronized reset, which is timed like data so that its
# recovery and removal checks at the clear pins are run.
set async_reset_ports [get_ports -quiet rst_n_async]
if {$::env(DESIGN_NAME) eq "mnr_top"} {
  set async_reset_ports [get_ports rst_n]
}

# Port delays, separate maximum and minimum
set port_inputs [all_inputs -no_clocks]
foreach port $async_reset_ports {
  set port_inputs [lsearch -inline -all -not -exact $port_inputs $port]
}
set_input_delay -max [expr {$clk_period * 0.3}] -clock port_clock $port_inputs
set_input_delay -min [expr {$clk_period * 0.05}] -clock port_clock $port_inputs
set_output_delay -max [expr {$clk_period * 0.3}] -clock port_clock [all_outputs]
set_output_delay -min [expr {$clk_period * 0.05}] -clock port_clock [all_outputs]

# Leave the asynchronous reset untimed
# Its assertion needs no clock, and its release is timed from the
# synchronizer flops on.
if {[llength $async_reset_ports] > 0} {
  set_false_path -from $async_reset_ports
}
