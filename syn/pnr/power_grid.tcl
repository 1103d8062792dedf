# supply pins off their net and check_power_grid per net, for 6_block.rpt
proc bz_power_grid_check { report } {
  set block [ord::get_db_block]
  foreach net_name {VDD VSS} type {POWER GROUND} {
    set net [$block findNet $net_name]
    if { $net == "NULL" } {
      puts $report "pg_pins $net_name missing"
      puts $report "pg_grid $net_name missing"
      continue
    }
    set off 0
    foreach inst [$block getInsts] {
      set kind [[$inst getMaster] getType]
      if { ![[$inst getMaster] isBlock] && ![string match "CORE*" $kind] } {
        continue
      }
      foreach iterm [$inst getITerms] {
        if { [[$iterm getMTerm] getSigType] != $type } {
          continue
        }
        set on [$iterm getNet]
        if { $on == "NULL" || [$on getName] != $net_name } {
          incr off
          puts "power grid: [$inst getName] pin [[$iterm getMTerm] getName] is not on $net_name"
        }
      }
    }
    puts $report "pg_pins $net_name $off"
    set connected [expr {![catch {
      check_power_grid -net $net_name -error_file $::env(REPORTS_DIR)/6_pg_$net_name.rpt
    } message]}]
    if { !$connected } {
      puts "power grid: check_power_grid on $net_name failed: $message"
    }
    puts $report "pg_grid $net_name $connected"
  }
}
