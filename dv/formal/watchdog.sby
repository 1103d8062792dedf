# watchdog monitors and recovery lines against a reference of the rules, at reduced bounds,
# unbounded by property-directed reachability
[options]
mode prove

[engines]
abc pdr

[script]
read_slang bz_pkg.sv bz_tmr_reg.sv bz_wd_monitor.sv bz_watchdog.sv formal_watchdog.sv --top formal_watchdog
prep -top formal_watchdog
async2sync

[files]
../../rtl/common/bz_pkg.sv
../../rtl/common/bz_tmr_reg.sv
../../rtl/watchdog/bz_wd_monitor.sv
../../rtl/watchdog/bz_watchdog.sv
formal_watchdog.sv
