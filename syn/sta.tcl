# static timing of the synthesized netlist at the slow corner, before placement (no wires)
set pdk $::env(PDK_ROOT)/ihp-sg13g2/libs.ref
set out $::env(SYNTH_OUT)
read_liberty $pdk/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
foreach macro {256x16_c2 256x32_c2 256x48_c2 256x64_c2 4096x8_c3 4096x16_c3} {
  read_liberty $pdk/sg13g2_sram/lib/RM_IHPSG13_1P_${macro}_bm_bist_slow_1p08V_125C.lib
}
read_verilog $out/bz_top.v
link_design bz_top
read_sdc [file dirname [info script]]/bz_top.sdc
report_checks -path_delay max -format full -digits 3 > $out/sta_max.txt
report_checks -path_delay min -format full -digits 3 > $out/sta_min.txt
report_wns > $out/sta_wns.txt
report_tns >> $out/sta_wns.txt
report_worst_slack -min >> $out/sta_wns.txt
exit
