# elaborates the shipped design and fails on latches, loops, undriven or multiply driven nets
yosys -import
source [file dirname [info script]]/macros.tcl
read_slang -f rtl/bz_top.f --top bz_top
hierarchy -check -top bz_top
yosys proc
select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
flatten
check -assert
stat -top bz_top
