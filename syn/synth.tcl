# full-size synthesis to IHP SG13G2 cells at the slow corner, area and flop report
yosys -import
set lib $::env(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
set out $::env(SYNTH_OUT)
source [file dirname [info script]]/macros.tcl
read_slang -f rtl/bz_top.f --top bz_top
hierarchy -check -top bz_top
synth -top bz_top -flatten
dfflibmap -liberty $lib
abc -liberty $lib
opt_clean
tee -o $out/synth_stat.txt stat -liberty $lib
write_json $out/bz_top.json
write_verilog -noattr $out/bz_top.v
