# elaboration check of one build: no latch, no combinational loop, no undriven or multiply driven net
yosys -import
set filelist [lindex $argv 0]
set top [expr {[llength $argv] > 1 ? [lindex $argv 1] : "ydm_top"}]
read_slang -D SYNTHESIS -F $filelist --top $top
hierarchy -check -top $top
yosys proc
flatten
check -assert -noinit
select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
