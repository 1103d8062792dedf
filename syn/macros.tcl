# IHP SG13G2 SRAM macros as black boxes, read from the PDK where it is installed
set sram_dir $::env(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/verilog
foreach macro {
  RM_IHPSG13_1P_256x16_c2_bm_bist
  RM_IHPSG13_1P_256x32_c2_bm_bist
  RM_IHPSG13_1P_256x48_c2_bm_bist
  RM_IHPSG13_1P_256x64_c2_bm_bist
  RM_IHPSG13_1P_4096x8_c3_bm_bist
  RM_IHPSG13_1P_4096x16_c3_bm_bist
} {
  yosys read_verilog -DFUNCTIONAL -lib $sram_dir/$macro.v
}
