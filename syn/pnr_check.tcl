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

# router violations
# A clean route leaves the report empty. Every line of the report must belong to a
# violation, and the count must agree with the router's own figure in its metrics.
# A missing report or metric stops the script, which fails the make target.
set drc_file [open [file join $::env(REPORTS_DIR) 5_route_drc.rpt]]
set violations 0
set unparsed 0
foreach line [split [read $drc_file] \n] {
  if {[regexp {^\s*violation type:} $line]} {
    incr violations
  } elseif {![regexp {^\s*(srcs:|bbox\s*=|congestion information:|$)} $line]} {
    incr unparsed
  }
}
close $drc_file
set metrics_file [open [file join $::env(LOG_DIR) 5_2_route.json]]
set metrics [read $metrics_file]
close $metrics_file
if {![regexp {"detailedroute__route__drc_errors"\s*:\s*(\d+)} $metrics -> router_count]} {
  error "5_2_route.json has no detailedroute__route__drc_errors"
}
check "unparsed DRC report lines" $unparsed [expr {$unparsed == 0}]
check "router violations" $violations [expr {$violations == 0 && $router_count == 0}]

# port delays
# Every data port must keep its own minimum and maximum delay through to the
# final constraints, as written back by the timer.
set sdc_name [file join $::env(OBJECTS_DIR) pnr_check.sdc]
write_sdc -no_timestamp $sdc_name
set sdc_file [open $sdc_name]
set port_delays [dict create]
foreach line [split [read $sdc_file] \n] {
  if {[regexp {^set_(input|output)_delay \S+ -clock \[get_clocks \{\S+\}\] -(min|max) -add_delay \[get_ports \{(.+)\}\]$} \
         $line -> direction min_max port]} {
    dict lappend port_delays "$direction $port" $min_max
  }
}
close $sdc_file
set unconstrained 0
foreach {direction ports} [list input [all_inputs -no_clocks] output [all_outputs]] {
  foreach port $ports {
    set key "$direction [get_full_name $port]"
    if {![dict exists $port_delays $key] || [lsort [dict get $port_delays $key]] ne {max min}} {
      incr unconstrained
    }
  }
}
check "ports without min and max" $unconstrained [expr {$unconstrained == 0}]

# slack at both corners
# A corner without a timed path reports an infinite slack, which fails.
foreach corner $::env(CORNERS) {
  foreach {kind min_max} {setup -max hold -min} {
    set slack [sta::worst_slack $min_max -corner $corner]
    set timed [expr {abs($slack) < 1e6}]
    check "$kind slack $corner (ps)" [expr {$timed ? [format %.1f $slack] : "no path"}] \
      [expr {$timed && $slack >= 0}]
  }
}

if {$failures > 0} {
  puts "$::env(DESIGN_NICKNAME): $failures check(s) failed"
  exit 1
}
puts "$::env(DESIGN_NICKNAME): all checks passed"
