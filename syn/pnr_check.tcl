# Sign-off checks after routing

set design $::env(DESIGN_NAME)
set failures {}

proc fail_now { message } {
  puts "\[pnr\] FAIL: $message"
  exit 1
}

# Require every input of the checks
foreach required [list \
  $::env(RESULTS_DIR)/6_final.odb \
  $::env(RESULTS_DIR)/6_final.sdc \
  $::env(RESULTS_DIR)/6_final.spef \
  $::env(REPORTS_DIR)/5_route_drc.rpt] {
  if { ![file exists $required] } {
    fail_now "$design has no [file tail $required]"
  }
}

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

# Check setup and hold at every corner
# A corner without a timed path reports an infinite slack, which fails too.
set slack [dict create]
foreach corner $::env(CORNERS) {
  foreach {kind direction} {setup -max hold -min} {
    set value [sta::worst_slack -corner $corner $direction]
    if { ![string is double -strict $value] || abs($value) > 1e12 } {
      lappend failures "no timed $kind path at $corner"
      dict set slack $kind $corner none
      continue
    }
    dict set slack $kind $corner [format %.1f $value]
    if { $value < 0 } {
      lappend failures "$kind slack [format %.1f $value] ps at $corner"
    }
  }
  puts [format "\[pnr\] corner %s: worst setup slack %s ps, worst hold slack %s ps" \
    $corner [dict get $slack setup $corner] [dict get $slack hold $corner]]
}

# Count nets left unrouted
set block [ord::get_db_block]
set unrouted 0
foreach net [$block getNets] {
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
  lappend failures "$unrouted unrouted nets"
}

# Count router DRC violations
set drc_count 0
set handle [open $::env(REPORTS_DIR)/5_route_drc.rpt r]
while { [gets $handle line] >= 0 } {
  if { [string match "violation type*" [string trim $line]] } {
    incr drc_count
  }
}
close $handle
puts "\[pnr\] router DRC violations: $drc_count"
if { $drc_count > 0 } {
  lappend failures "$drc_count router DRC violations"
}

# Measure instances and die area
set instances [llength [$block getInsts]]
set die [$block getDieArea]
set microns [$block getDbUnitsPerMicron]
set die_area [expr {double([$die dx]) * [$die dy] / ($microns * $microns)}]
puts [format "\[pnr\] instances %d, die area %.1f um2" $instances $die_area]

# Append the result line of this unit
# Earlier lines of the same unit stay, so the file keeps every run in order.
if { [info exists ::env(PNR_RESULTS)] && $::env(PNR_RESULTS) != "" } {
  set params [string map {" " =} [string trim [expr {[info exists ::env(PNR_PARAMS)] ? $::env(PNR_PARAMS) : ""}]]]
  if { $params == "" } {
    set params default
  }
  set commit [expr {[info exists ::env(PNR_COMMIT)] ? $::env(PNR_COMMIT) : "unknown"}]
  set verdict [expr {[llength $failures] == 0 ? "pass" : "FAIL"}]
  set handle [open $::env(PNR_RESULTS) a]
  puts $handle [join [list $design $params $commit $instances [format %.1f $die_area] \
    [dict get $slack setup WC] [dict get $slack setup BC] \
    [dict get $slack hold WC] [dict get $slack hold BC] \
    $unrouted $drc_count $verdict] "\t"]
  close $handle
}

if { [llength $failures] > 0 } {
  puts "\[pnr\] FAIL: $design: [join $failures {, }]"
  exit 1
}
puts "\[pnr\] PASS: $design"
