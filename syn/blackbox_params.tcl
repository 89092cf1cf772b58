# OpenSTA reads no parameters on instances, so the black boxes lose theirs
# before the glue is written out. The assembled netlist takes the channel and
# port netlists in their place.
foreach box $::env(SYNTH_BLACKBOXES) {
  set cells "$::env(DESIGN_NAME)/t:$box"
  set names [dict create]
  set dump [tee -q -s result.string dump $cells]
  foreach {-> name} [regexp -all -inline -line {^\s*parameter \\(\S+) } $dump] {
    dict set names $name 1
  }
  foreach name [dict keys $names] {
    setparam -unset $name $cells
  }
}
