# Macro placement of the write data path (YDM_UNIT=wrdata, 40% utilization, a die
# 138 um wide). The macro placer set the register files against the core edges,
# where their M1 to M4 blockage lay across the pins' escape routes. Here they
# stand in columns in the middle, at least 13 um inside the core edge, all at R0:
# a register file has its pins in one column on its left edge on M4, so each
# column has a channel of its own on its left for those pins.
# The line buffer: nine 64x64 files, three columns of three.
set buffer {u_buffer.g_macro.u_regfile.g_row\[0\].g_column\[%d\].g_64x64.u_macro}
set i 0
foreach x {24.0 42.0 60.0} {
  foreach y {21.0 55.0 89.0} {
    place_macro -macro_name [format $buffer $i] -location [list $x $y] -orientation R0
    incr i
  }
}

# The in-flight lines: thirteen 32x46 files, two columns of five and one of three.
set flight {u_flight.g_macro.u_regfile.g_row\[0\].g_column\[%d\].g_32x46.u_macro}
set i 0
foreach {x rows} {78.0 {17.0 38.8 60.6 82.4 104.2} 94.0 {17.0 38.8 60.6 82.4 104.2} 110.0 {38.8 60.6 82.4}} {
  foreach y $rows {
    place_macro -macro_name [format $flight $i] -location [list $x $y] -orientation R0
    incr i
  }
}
