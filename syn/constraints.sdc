set clk_period 2083

# port budgets, as a fraction of the period
# The unit driving an input sits on the same clock tree, so its earliest launch
# trails the ideal edge by about the insertion delay (100 to 200 ps here). The
# minimum input delay allows for that.
set input_max [expr {0.20 * $clk_period}]
set input_min [expr {0.10 * $clk_period}]
set output_max [expr {0.20 * $clk_period}]
set output_min 0.0

create_clock -name clk_i -period $clk_period [get_ports clk_i]

set inputs [all_inputs -no_clocks]
set_input_delay -clock clk_i -max $input_max $inputs
set_input_delay -clock clk_i -min $input_min $inputs
set_output_delay -clock clk_i -max $output_max [all_outputs]
set_output_delay -clock clk_i -min $output_min [all_outputs]

# unit budgets
# The tag table's ct_walk_o is loaded straight into the R sequencer's walk_q
# register, which takes about 140 ps with setup before placement, so its output
# budget is 15% of the period.
set cut_through_walk [get_ports -quiet ct_walk_o*]
if {[llength $cut_through_walk] > 0} {
  set_output_delay -clock clk_i -max [expr {0.15 * $clk_period}] $cut_through_walk
}

# The top feeds rst_ni only to its reset synchronizer, which re-times the release,
# so the assertion is asynchronous there. A unit run sees the synchronized reset on
# rst_ni and times its recovery and removal like any other input.
set synchronizer [get_cells -quiet -hierarchical *u_reset_sync*]
if {[llength $synchronizer] > 0} {
  set_false_path -from [get_ports rst_ni]
}
