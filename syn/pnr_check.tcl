source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef [file join $::env(RESULTS_DIR) 6_final.spef]

set failures 0
proc check {name value passed} {
  upvar failures failures
  puts [format "%-28s %12s  %s" $name $value [expr {$passed ? "pass" : "FAIL"}]]
  if {!$passed} {
    incr failures
  }
}

# routing
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
check "unrouted nets" $unrouted [expr {$unrouted == 0}]

# A missing router report counts as a failure.
set drc_report [file join $::env(REPORTS_DIR) 5_route_drc.rpt]
if {[file exists $drc_report]} {
  set drc_file [open $drc_report]
  set violations [regexp -all -line {^\s*violation type} [read $drc_file]]
  close $drc_file
  if {$violations == 0 && [file size $drc_report] > 0} {
    set violations "unparsed"
  }
  check "router violations" $violations [expr {$violations eq "0"}]
} else {
  check "router violations" "no report" 0
}

# slack at both corners
foreach corner $::env(CORNERS) {
  set setup [sta::worst_slack -max -corner $corner]
  set hold [sta::worst_slack -min -corner $corner]
  check "setup slack $corner (ps)" [format %.1f $setup] [expr {$setup >= 0}]
  check "hold slack $corner (ps)" [format %.1f $hold] [expr {$hold >= 0}]
}

if {$failures > 0} {
  puts "$::env(DESIGN_NICKNAME): $failures check(s) failed"
  exit 1
}
puts "$::env(DESIGN_NICKNAME): all checks passed"
