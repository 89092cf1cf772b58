# elaboration check of one build: no latch, no combinational loop, no undriven or multiply driven net
yosys -import
set filelist [lindex $argv 0]
read_slang -D SYNTHESIS -F $filelist --top ydm_top
hierarchy -check -top ydm_top
yosys proc
flatten
check -assert -noinit
select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
