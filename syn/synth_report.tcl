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

# Block of a pin or port in an assembled netlist. A port name has no slash.
proc block_of {name kind} {
  if {[string first / $name] < 0} {
    return $kind
  }
  if {[string match {g_chan\[*} $name]} {
    return channels
  }
  if {[string match {g_port\[*} $name]} {
    return ports
  }
  return glue
}

# A search from a set of pins repeats the arrival search, which takes minutes
# on the assembled netlist, so that run reads everything from the worst path of
# each endpoint below the margin instead.
set assembled [expr {[info exists ::env(SYNTH_NETLIST_FILES)] && $::env(SYNTH_NETLIST_FILES) ne ""}]
set period [get_property [lindex [all_clocks] 0] period]
set margin [expr {$assembled ? 0.1 * $period : 0.0}]
set path_ends [find_timing_paths -path_delay max -corner WC -slack_max $margin \
  -group_path_count 10000000 -endpoint_path_count 1]

# failing endpoints by unit, with the start of the worst one
set units [dict create]
set pairs [dict create]
foreach path_end $path_ends {
  set end_name [get_full_name [get_property $path_end endpoint]]
  set start_name [get_full_name [get_property $path_end startpoint]]
  set slack [get_property $path_end slack]
  set pair "[block_of $start_name inputs] -> [block_of $end_name outputs]"
  if {![dict exists $pairs $pair]} {
    dict set pairs $pair [list 0 $slack $start_name $end_name]
  }
  lassign [dict get $pairs $pair] count worst worst_from worst_to
  if {$slack < $worst} {
    lassign [list $slack $start_name $end_name] worst worst_from worst_to
  }
  dict set pairs $pair [list [expr {$count + ($slack < 0)}] $worst $worst_from $worst_to]
  if {$slack >= 0} {
    continue
  }
  set unit [unit_of $end_name]
  set start [unit_of $start_name]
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

if {$assembled} {
  puts $out [format "\nworst path of each endpoint below %.0f ps, by blocks (WC)" $margin]
  puts $out [format "%-22s %8s %12s  %s" blocks failing "worst (ps)" "worst path"]
  foreach {pair entry} [lsort -stride 2 -real -index {1 1} $pairs] {
    lassign $entry count slack start_name end_name
    puts $out [format "%-22s %8d %12.1f  %s -> %s" $pair $count $slack $start_name $end_name]
  }

  # Paths from the AR inputs and the ports into the channels hide behind the
  # configuration registers at most endpoints, so they are searched on their own.
  set port_regs {}
  foreach inst [all_registers -cells] {
    if {[string match {g_port\[*} [get_full_name $inst]]} {
      lappend port_regs $inst
    }
  }
  puts $out "\nworst path from (WC)"
  foreach {name from} [list s_axi_ar_i [get_ports s_axi_ar_i*] ports $port_regs] {
    set path_end [find_timing_paths -path_delay max -corner WC -from $from \
      -group_path_count 1 -endpoint_path_count 1]
    if {[llength $path_end] == 0} {
      puts $out [format "%-12s no path" $name]
      continue
    }
    puts $out [format "%-12s %10.1f ps  %s -> %s" $name [get_property $path_end slack] \
      [get_full_name [get_property $path_end startpoint]] \
      [get_full_name [get_property $path_end endpoint]]]
  }
} else {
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

  # register groups searched on their own
  # A passing group never shows in the failing table, so the port arbiter's aged order,
  # the scheduler's kept change of mode and the refresh engine's lead division and urgent
  # threshold are timed here from and to their registers. The flops of a module's outputs
  # take the output's name.
  set groups {
    aged_before_q *aged_before_q*
    committed_q *committed_q*
    commit_cas_q *commit_cas_q*
    commit_run_q *commit_run_q*
    act_write_q *act_write_o$*
    write_mode_q *write_mode_o$*
    lead_q *u_credit?lead_*
    urgent_from_q *urgent_from_q*
    urgent_q *u_refresh?urgent_q$*
  }
  set registers [all_registers -cells]
  set group_report [file join $::env(REPORTS_DIR) synth_groups.rpt]
  close [open $group_report w]
  puts $out "\nregister groups (WC)"
  puts $out [format "%-14s %6s %12s %12s  %s" group flops "from (ps)" "to (ps)" "worst path"]
  foreach {group pattern} $groups {
    set cells {}
    foreach inst $registers {
      if {[string match $pattern [get_full_name $inst]]} {
        lappend cells $inst
      }
    }
    if {[llength $cells] == 0} {
      puts $out [format "%-14s %6s" $group none]
      continue
    }
    set slacks {}
    set worst ""
    set text "no path"
    foreach direction {-from -to} {
      set path_end [find_timing_paths -path_delay max -corner WC $direction $cells \
        -group_path_count 1 -endpoint_path_count 1]
      if {[llength $path_end] == 0} {
        lappend slacks "no path"
        continue
      }
      # a later search frees the path, so it is read out first
      set slack [get_property $path_end slack]
      lappend slacks [format "%.1f" $slack]
      if {$worst eq "" || $slack < $worst} {
        set worst $slack
        set text "[get_full_name [get_property $path_end startpoint]] ->\
          [get_full_name [get_property $path_end endpoint]]"
      }
      report_checks -path_delay max -corner WC $direction $cells -group_path_count 1 \
        -endpoint_path_count 1 -fields {fanout cap slew} -digits 1 >> $group_report
    }
    puts $out [format "%-14s %6d %12s %12s  %s" $group [llength $cells] {*}$slacks $text]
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
