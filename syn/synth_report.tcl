source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc
source [file join [file dirname [info script]] data_pins_only.tcl]

set report [file join $::env(REPORTS_DIR) synth_timing.rpt]
set out [open $report w]

# size
set cells [llength [get_cells *]]
set macros 0
foreach inst [[ord::get_db_block] getInsts] {
  if {[[$inst getMaster] isBlock]} {
    incr macros
  }
}
set area 0.0
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  set area [expr {$area + [ord::dbu_to_microns [$master getWidth]] * \
    [ord::dbu_to_microns [$master getHeight]]}]
}
puts $out [format "cells %d (macros %d)" $cells $macros]
puts $out [format "area %.1f um2" $area]

# slack at the slow corner
puts $out [format "worst setup slack %.1f ps (WC)" [sta::worst_slack -max -corner WC]]
puts $out [format "total negative slack %.1f ps (WC)" [sta::total_negative_slack -max -corner WC]]

# Unit of a pin, two levels deep. Kept modules are separated by a slash and
# flattened ones by a dot in the cell name. The generate index is dropped so that
# the same unit in every channel and port counts together.
proc unit_of {name} {
  set parts [split $name /]
  if {[llength $parts] > 2} {
    set unit [join [lrange $parts 0 end-2] /]
    set levels [split [string map {/ .} $unit] .]
  } else {
    set levels [lrange [split [lindex $parts 0] .] 0 end-1]
  }
  set unit [regsub -all {\[[0-9]+\]} [join [lrange $levels 0 2] .] {}]
  if {$unit eq ""} {
    set unit "(top)"
  }
  return $unit
}

# failing endpoints by unit, with the start of the worst one
set failing [find_timing_paths -path_delay max -corner WC -slack_max 0 \
  -group_path_count 1000000 -endpoint_path_count 1]
set units [dict create]
foreach path_end $failing {
  set unit [unit_of [get_full_name [get_property $path_end endpoint]]]
  set start [unit_of [get_full_name [get_property $path_end startpoint]]]
  set slack [get_property $path_end slack]
  if {![dict exists $units $unit]} {
    dict set units $unit [list 0 $slack $start]
  }
  lassign [dict get $units $unit] count unit_worst worst_start
  if {$slack < $unit_worst} {
    set unit_worst $slack
    set worst_start $start
  }
  dict set units $unit [list [incr count] $unit_worst $worst_start]
}
puts $out "\nfailing endpoints by unit (WC)"
puts $out [format "%-40s %8s %12s  %s" unit endpoints "worst (ps)" "start of worst"]
foreach {unit entry} [lsort -stride 2 -real -index {1 1} $units] {
  lassign $entry count unit_worst worst_start
  puts $out [format "%-40s %8d %12.1f  %s" $unit $count $unit_worst $worst_start]
}

# worst slack from each input bus
set buses [dict create]
foreach port [get_ports -quiet [all_inputs -no_clocks]] {
  dict set buses [regsub {\[[0-9]+\]$} [get_full_name $port] {}] 1
}
puts $out "\nworst slack from each input (WC)"
foreach bus [lsort [dict keys $buses]] {
  set path_end [find_timing_paths -path_delay max -corner WC -from [get_ports $bus*] \
    -group_path_count 1 -endpoint_path_count 1]
  if {[llength $path_end] == 0} {
    continue
  }
  puts $out [format "%-28s %10.1f ps  to %s" $bus [get_property $path_end slack] \
    [get_full_name [get_property $path_end endpoint]]]
}

# Paths between the blocks of an assembled netlist. Registers and macros are
# grouped by the top-level instance that holds them, and the glue is every
# instance outside the channels and ports.
proc block_of {name} {
  if {[string match {g_chan\[*} $name]} {
    return channels
  }
  if {[string match {g_port\[*} $name]} {
    return ports
  }
  return glue
}

set blocks [dict create]
foreach inst [all_registers -cells] {
  dict lappend blocks [block_of [get_full_name $inst]] $inst
}
foreach inst [[ord::get_db_block] getInsts] {
  if {[[$inst getMaster] isBlock]} {
    dict lappend blocks [block_of [$inst getName]] [sta::find_instance [$inst getName]]
  }
}
if {[dict exists $blocks channels] && [dict exists $blocks ports]} {
  dict set blocks inputs [all_inputs -no_clocks]
  dict set blocks outputs [all_outputs]
  puts $out "\nworst slack between blocks (WC)"
  foreach from {inputs ports channels glue} {
    foreach to {ports channels glue outputs} {
      if {$from eq $to} {
        continue
      }
      set path_end [find_timing_paths -path_delay max -corner WC \
        -from [dict get $blocks $from] -to [dict get $blocks $to] \
        -group_path_count 1 -endpoint_path_count 1]
      if {[llength $path_end] == 0} {
        puts $out [format "%-8s -> %-8s %10s" $from $to "no path"]
        continue
      }
      puts $out [format "%-8s -> %-8s %10.1f ps  %s -> %s" $from $to \
        [get_property $path_end slack] \
        [get_full_name [get_property $path_end startpoint]] \
        [get_full_name [get_property $path_end endpoint]]]
    }
  }
}

# worst paths
puts $out "\nworst paths (WC)"
set paths [find_timing_paths -path_delay max -corner WC -group_path_count 5 \
  -endpoint_path_count 1 -sort_by_slack]
foreach path_end $paths {
  puts $out [format "%10.1f ps  %s -> %s" \
    [get_property $path_end slack] \
    [get_full_name [get_property $path_end startpoint]] \
    [get_full_name [get_property $path_end endpoint]]]
}
close $out

report_checks -path_delay max -corner WC -group_path_count 5 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1 > [file join $::env(REPORTS_DIR) synth_paths.rpt]

puts [exec cat $report]
