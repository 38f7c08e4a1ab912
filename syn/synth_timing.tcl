# Setup timing after synthesis

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_2_yosys.v 1_2_yosys.sdc

# Time data pins only
# The reset tree is not buffered until placement, so its recovery checks
# would report the unbuffered fanout of the synchronizer and hide real paths.
set sta_recovery_removal_checks_enabled 0

set corner $::env(CORNER)
set path_count 40
set report_file $::env(REPORTS_DIR)/synth_setup.rpt
set internal_file $::env(REPORTS_DIR)/synth_setup_internal.rpt

# Summarize the worst slack
set worst [sta::worst_slack -corner $corner -max]
puts [format "\[synth\] worst setup slack at corner %s: %.1f ps" $corner $worst]

# Count failing endpoints
set failing [llength [find_timing_paths -path_delay max -scenes $corner \
  -slack_max 0 -group_path_count 1000000 -endpoint_path_count 1]]
puts "\[synth\] endpoints with negative setup slack: $failing"

# Write the worst paths, one per endpoint
puts "\[synth\] writing $path_count worst paths to $report_file"
report_checks -path_delay max -scenes $corner -group_path_count $path_count \
  -endpoint_path_count 1 -fields {fanout cap slew} -digits 1 > $report_file

# Write the worst paths between flops
# A unit run as its own top sees its neighbours' registers as ports with
# external delays, so its paths between flops are listed apart.
set flop_paths [find_timing_paths -path_delay max -scenes $corner \
  -from [all_registers -clock_pins] -to [all_registers -data_pins]]
if { [llength $flop_paths] > 0 } {
  set flop_slack [get_property [lindex $flop_paths 0] slack]
  puts [format "\[synth\] worst setup slack between flops: %.1f ps" $flop_slack]
}
puts "\[synth\] writing $path_count worst paths between flops to $internal_file"
report_checks -path_delay max -scenes $corner -group_path_count $path_count \
  -endpoint_path_count 1 -fields {fanout cap slew} -digits 1 \
  -from [all_registers -clock_pins] -to [all_registers -data_pins] > $internal_file

# Name the block of an endpoint
# Generate scopes are kept with the instance below them, and their indices are
# merged, so both antennas of a unit fall into one block. A hierarchical
# netlist separates its levels with slashes and a flat one with dots. The pin
# and the cell that owns it are dropped, so that a flop placed directly in a
# block counts for that block and not as a block of its own.
proc endpoint_block { pin_name } {
  if { [string first / $pin_name] < 0 } {
    return "(top)"
  }
  set block {}
  set levels 0
  foreach part [lrange [split [string map {/ .} $pin_name] .] 0 end-2] {
    lappend block [regsub {\[[0-9]+\]} $part {[*]}]
    if { ![string match g_* $part] } {
      incr levels
    }
    if { $levels == 2 } {
      break
    }
  }
  if { $block == {} } {
    return "(top)"
  }
  return [join $block .]
}

# Write the worst path of every block
set block_file $::env(REPORTS_DIR)/synth_setup_blocks.rpt
puts "\[synth\] writing the worst path of every block to $block_file"
set all_paths [find_timing_paths -path_delay max -scenes $corner \
  -slack_max 1e30 -group_path_count 1000000 -endpoint_path_count 1]
set block_worst [dict create]
foreach path $all_paths {
  set endpoint [get_full_name [get_property $path endpoint]]
  set block [endpoint_block $endpoint]
  if { ![dict exists $block_worst $block] } {
    set startpoint [get_full_name [get_property $path startpoint]]
    set arrival [get_property [lindex [get_property $path points] end] arrival]
    dict set block_worst $block [list [get_property $path slack] $arrival $startpoint $endpoint]
  }
}
if { [dict size $block_worst] == 0 } {
  puts "\[synth\] error: no timed path found for the block report"
  exit 1
}
set handle [open $block_file w]
puts $handle [format "%-36s %9s %9s  %s" "Block" "Slack" "Arrival" "Startpoint -> Endpoint"]
dict for {block worst} $block_worst {
  lassign $worst slack arrival startpoint endpoint
  puts $handle [format "%-36s %9.1f %9.1f  %s -> %s" $block $slack $arrival $startpoint $endpoint]
}
close $handle
