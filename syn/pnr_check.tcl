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
set sta_recovery_removal_checks_enabled 1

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

# Check the reset release at the clear pins
# The setup and hold figures above include recovery and removal, and these
# lines show them apart. A unit with clear pins but no timed check fails,
# because its reset would then be untimed. In the synchronizer the clear pins
# hang on the raw reset only, whose false path leaves them untimed.
set async_pins [all_registers -async_pins]
set untimed_reset [expr {[llength [get_ports -quiet rst_n_async]] > 0}]
foreach corner $::env(CORNERS) {
  foreach {kind direction} {recovery max removal min} {
    if { [llength $async_pins] == 0 || $untimed_reset } {
      dict set slack $kind $corner none
      continue
    }
    set paths [find_timing_paths -path_delay $direction -scenes $corner \
      -to $async_pins -group_path_count 1 -endpoint_path_count 1]
    if { [llength $paths] == 0 } {
      lappend failures "no timed $kind check at $corner"
      dict set slack $kind $corner none
      continue
    }
    set value [get_property [lindex $paths 0] slack]
    dict set slack $kind $corner [format %.1f $value]
    if { $value < 0 } {
      lappend failures "$kind slack [format %.1f $value] ps at $corner"
    }
  }
  if { $untimed_reset } {
    puts "\[pnr\] corner $corner: [llength $async_pins] clear pins on the untimed raw reset"
  } else {
    puts [format "\[pnr\] corner %s: %d clear pins, worst recovery slack %s ps, worst removal slack %s ps" \
      $corner [llength $async_pins] [dict get $slack recovery $corner] [dict get $slack removal $corner]]
  }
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
  # Keep the commit a string, because expr reads a hash such as 53767e5 as a number
  set commit unknown
  if { [info exists ::env(PNR_COMMIT)] && $::env(PNR_COMMIT) != "" } {
    set commit $::env(PNR_COMMIT)
  }
  set verdict [expr {[llength $failures] == 0 ? "pass" : "FAIL"}]
  set handle [open $::env(PNR_RESULTS) a]
  puts $handle [join [list $design $params $commit $instances [format %.1f $die_area] \
    [dict get $slack setup WC] [dict get $slack setup BC] \
    [dict get $slack hold WC] [dict get $slack hold BC] \
    [dict get $slack recovery WC] [dict get $slack removal BC] \
    $unrouted $drc_count $verdict] "\t"]
  close $handle
}

if { [llength $failures] > 0 } {
  puts "\[pnr\] FAIL: $design: [join $failures {, }]"
  exit 1
}
puts "\[pnr\] PASS: $design"
