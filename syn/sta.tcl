# pre-placement timing of the synthesized netlist at the slow corner, without wires
set pdk $::env(PDK_ROOT)/ihp-sg13g2/libs.ref
set out $::env(SYNTH_OUT)
set top $::env(SYNTH_TOP)
set macros {256x16_c2 256x32_c2 256x48_c2 256x64_c2 4096x8_c3 4096x16_c3}

read_lef $pdk/sg13g2_stdcell/lef/sg13g2_tech.lef
read_lef $pdk/sg13g2_stdcell/lef/sg13g2_stdcell.lef
read_liberty $pdk/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
foreach macro $macros {
  read_lef $pdk/sg13g2_sram/lef/RM_IHPSG13_1P_${macro}_bm_bist.lef
  read_liberty $pdk/sg13g2_sram/lib/RM_IHPSG13_1P_${macro}_bm_bist_slow_1p08V_125C.lib
}
read_verilog $out/$top.v
link_design $top
read_sdc [file dirname [info script]]/bz_top.sdc
set_dont_use {sg13g2_lgcp_1 sg13g2_slgcp_1 sg13g2_sighold sg13g2_dfrbp_2}

# design rules, with gain-based buffering because nothing is placed yet
buffer_ports -inputs -outputs
repair_design -pre_placement
set drv [open $out/sta_drv.txt w]
foreach {check count} [list \
    max_slew [sta::max_slew_violation_count] \
    max_capacitance [sta::max_capacitance_violation_count] \
    max_fanout [sta::max_fanout_violation_count]] {
  puts $drv "$check violations: $count"
}
close $drv
report_check_types -max_slew -max_capacitance -max_fanout -violators >> $out/sta_drv.txt
set drv_count [expr {[sta::max_slew_violation_count] + [sta::max_capacitance_violation_count]
                     + [sta::max_fanout_violation_count]}]

# clear pins, timed once repair_design has buffered the reset nets to the fanout limit;
# tied-off pins have no check, and pins reached only from the asynchronous inputs are
# false paths, so any other pin without a check fails
set sta_recovery_removal_checks_enabled 1
set clear_pins {}
set tied_count 0
set async_only_count 0
set untimed {}
foreach pin [all_registers -async_pins] {
  if {[sta::pin_sim_logic_value $pin] in {0 1}} {
    incr tied_count
    continue
  }
  lappend clear_pins $pin
  if {[get_property $pin slack_max] ne "INF" && [get_property $pin slack_min] ne "INF"} {
    continue
  }
  set from_ports 1
  foreach start [get_fanin -to $pin -flat -startpoints_only] {
    if {![get_property $start is_port]} {
      set from_ports 0
    }
  }
  if {$from_ports} {
    incr async_only_count
  } else {
    lappend untimed $pin
  }
}

# fanout of the reset nets left by repair_design
set reset_nets 0
set reset_fanout 0
set reset_fanout_net ""
if {[llength $clear_pins]} {
  foreach pin [get_fanin -to $clear_pins -flat] {
    if {[get_property $pin direction] ne "output"} {
      continue
    }
    set net [get_nets -of_objects $pin]
    set fanout [llength [get_pins -of_objects $net -filter "direction == input"]]
    incr reset_nets
    if {$fanout > $reset_fanout} {
      set reset_fanout $fanout
      set reset_fanout_net [get_full_name $net]
    }
  }
}

# ten worst setup paths
proc path_line {path} {
  format "%10.3f  %-70s  %s" [get_property $path slack] \
    [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]
}

# the next search frees the paths, so their lines and worst slack are taken at once
proc path_lines {check paths} {
  global slack
  if {[llength $paths]} {
    set slack($check) [get_property [lindex $paths 0] slack]
  }
  set lines {}
  foreach path $paths {
    lappend lines [path_line $path]
  }
  return $lines
}

set summary [open $out/sta_summary.txt w]
puts $summary "setup paths, slow corner, before placement"
puts $summary [format "%10s  %-70s  %s" slack startpoint endpoint]
set worst [path_lines setup [find_timing_paths -path_delay max -path_group clk \
  -group_path_count 10 -endpoint_path_count 1 -sort_by_slack]]
foreach line $worst {
  puts $summary $line
}
report_checks -path_delay max -path_group clk -group_path_count 10 -endpoint_path_count 1 \
  -format full -fields {fanout cap slew} -digits 3 > $out/sta_max.txt

# hold is only reported: without a clock tree and hold repair, the SRAM macros' hold time
# of about 1 ns and the outputs' hold budget leave it negative
report_checks -path_delay min -path_group clk -format full -digits 3 > $out/sta_min.txt
path_lines hold [find_timing_paths -path_delay min -path_group clk]

# worst setup path ending in each unit, by the instance name of the endpoint
set units {
  timing          u_timing.*
  capture         u_encoder.u_capture.*
  conv            u_encoder.u_conv.*
  dense           u_encoder.u_dense.*
  scorer          u_encoder.u_scorer.*
  side-band       u_encoder.*
  dec_dense       u_decoder.u_dense.*
  dec_tconv       u_decoder.u_tconv.*
  dec_act_delay   u_decoder.u_act_delay.*
  dec_error       u_decoder.u_error.*
  decoder         u_decoder.*
  framer          u_framer.*
  weight_store    u_store.*
  dec_store       u_dec_store.*
  latency_buffer  u_buffer.*
  readout         u_readout.*
  slow_control    {u_i2c.* u_regfile.* u_seu.*}
  histogram       u_hist.*
  watchdog        u_watchdog.*
}
if {$top ne "bz_top"} {
  set units [list $top *]
}

set endpoints [all_registers -data_pins]
foreach cell [get_cells -quiet *] {
  if {[string match RM_IHPSG13_* [get_property [get_lib_cells -of_objects $cell] name]]} {
    foreach pin [get_pins -of_objects $cell -filter "direction == input"] {
      if {![string match *BIST* [get_name $pin]] && ![string match *CLK [get_name $pin]]} {
        lappend endpoints $pin
      }
    }
  }
}
array set unit_pins {}
foreach pin $endpoints {
  set name [get_full_name $pin]
  foreach {unit patterns} $units {
    set hit 0
    foreach pattern $patterns {
      if {[string match $pattern $name]} {
        set hit 1
        break
      }
    }
    if {$hit} {
      lappend unit_pins($unit) $pin
      break
    }
  }
}

puts $summary ""
puts $summary "worst setup path per unit"
puts $summary [format "%-16s %10s  %-70s  %s" unit slack startpoint endpoint]
foreach {unit patterns} $units {
  if {![info exists unit_pins($unit)]} {
    puts $summary [format "%-16s %10s" $unit "no endpoints"]
    continue
  }
  foreach path [find_timing_paths -path_delay max -path_group clk -to $unit_pins($unit)] {
    puts $summary [format "%-16s %s" $unit [path_line $path]]
  }
  report_checks -path_delay max -path_group clk -to $unit_pins($unit) -format full \
    -fields {fanout cap slew} -digits 3 > $out/sta_unit_$unit.txt
}

# recovery and removal
puts $summary ""
puts $summary "clear pins: [llength $clear_pins] driven, $async_only_count from the asynchronous\
  inputs only, [llength $untimed] not timed, $tied_count tied off"
puts $summary "reset nets: $reset_nets, worst fanout $reset_fanout ($reset_fanout_net)"
if {[llength $clear_pins]} {
  foreach {check delay} {recovery max removal min} {
    set lines [path_lines $check [find_timing_paths -path_delay $delay -to $clear_pins \
      -group_path_count 5 -endpoint_path_count 1 -sort_by_slack]]
    puts $summary ""
    puts $summary "$check paths, slow corner, before placement"
    puts $summary [format "%10s  %-70s  %s" slack startpoint endpoint]
    foreach line $lines {
      puts $summary $line
    }
    if {![llength $lines]} {
      puts $summary [format "%10s" none]
    }
    report_checks -path_delay $delay -to $clear_pins -group_path_count 10 -endpoint_path_count 1 \
      -format full -fields {fanout cap slew} -digits 3 > $out/sta_$check.txt
  }
}
close $summary

set figures [open $out/sta_wns.txt w]
foreach check {setup hold recovery removal} {
  if {[info exists slack($check)]} {
    puts $figures [format "worst %-8s %8.3f" $check $slack($check)]
  } else {
    puts $figures [format "worst %-8s %8s" $check none]
  }
}
close $figures
report_tns >> $out/sta_wns.txt

set failures {}
if {$drv_count > 0} {
  lappend failures "$drv_count design rule violations after repair"
}
if {![llength $worst]} {
  lappend failures "no setup paths"
}
foreach check {setup recovery removal} {
  if {[info exists slack($check)] && $slack($check) < 0} {
    lappend failures [format "worst %s slack %.3f ns" $check $slack($check)]
  }
}
foreach check {recovery removal} {
  if {[llength $clear_pins] > $async_only_count && ![info exists slack($check)]} {
    lappend failures "no $check paths"
  }
}
if {[llength $untimed]} {
  lappend failures "[llength $untimed] clear pins behind flops without a recovery or removal check,\
    first [get_full_name [lindex $untimed 0]]"
}
foreach {unit patterns} $units {
  if {![info exists unit_pins($unit)]} {
    lappend failures "no endpoints in $unit"
  }
}
foreach failure $failures {
  puts "timing check failed: $failure"
}
if {![llength $failures]} {
  puts "timing checks passed"
}
exit [expr {[llength $failures] > 0}]
