# Sign-off checks after routing

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]

set failures 0

# Read extracted parasitics
set spef_file $::env(RESULTS_DIR)/6_final.spef
if { ![file exists $spef_file] } {
  puts "\[pnr\] FAIL: no extracted parasitics in $spef_file"
  exit 1
}
read_spef $spef_file

# Check setup and hold at every corner
foreach corner $::env(CORNERS) {
  set setup [sta::worst_slack -corner $corner -max]
  set hold [sta::worst_slack -corner $corner -min]
  puts [format "\[pnr\] corner %s: worst setup slack %.1f ps, worst hold slack %.1f ps" \
    $corner $setup $hold]
  if { $setup < 0 || $hold < 0 } {
    incr failures
  }
}

# Count nets left unrouted
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  if { [$net getWire] == "NULL" } {
    incr unrouted
  }
}
puts "\[pnr\] unrouted nets: $unrouted"
if { $unrouted > 0 } {
  incr failures
}

# Count router DRC violations
set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
if { ![file exists $drc_file] } {
  puts "\[pnr\] FAIL: no router DRC report in $drc_file"
  exit 1
}
set drc_count 0
set handle [open $drc_file r]
while { [gets $handle line] >= 0 } {
  if { [string match "violation type*" [string trim $line]] } {
    incr drc_count
  }
}
close $handle
puts "\[pnr\] router DRC violations: $drc_count"
if { $drc_count > 0 } {
  incr failures
}

if { $failures > 0 } {
  puts "\[pnr\] FAIL: $failures sign-off checks failed"
  exit 1
}
puts "\[pnr\] PASS"
