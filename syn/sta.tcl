# pre-placement timing of the synthesized netlist at the slow corner: high-fanout nets are
# buffered first, wires are not modelled, and reset recovery is left to the layout flow
set pdk $::env(PDK_ROOT)/ihp-sg13g2/libs.ref
set out $::env(SYNTH_OUT)
set macros {256x16_c2 256x32_c2 256x48_c2 256x64_c2 4096x8_c3 4096x16_c3}
read_lef $pdk/sg13g2_stdcell/lef/sg13g2_tech.lef
read_lef $pdk/sg13g2_stdcell/lef/sg13g2_stdcell.lef
read_liberty $pdk/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
foreach macro $macros {
  read_lef $pdk/sg13g2_sram/lef/RM_IHPSG13_1P_${macro}_bm_bist.lef
  read_liberty $pdk/sg13g2_sram/lib/RM_IHPSG13_1P_${macro}_bm_bist_slow_1p08V_125C.lib
}
read_verilog $out/bz_top.v
link_design bz_top
read_sdc [file dirname [info script]]/bz_top.sdc
set sta_recovery_removal_checks_enabled 0
set_max_fanout 16 [current_design]
repair_design
report_checks -path_delay max -format full -digits 3 > $out/sta_max.txt
report_checks -path_delay min -format full -digits 3 > $out/sta_min.txt
report_wns > $out/sta_wns.txt
report_tns >> $out/sta_wns.txt
report_worst_slack -min >> $out/sta_wns.txt
exit
