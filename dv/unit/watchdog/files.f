rtl/common/bz_pkg.sv
rtl/common/bz_tmr_reg.sv
rtl/common/bz_rst_vote.sv
rtl/common/bz_rst_sync.sv
rtl/watchdog/bz_wd_monitor.sv
rtl/watchdog/bz_watchdog.sv
dv/unit/watchdog/tb_watchdog.sv
