`verilator_config

// the tmr voter checks its copies under reset-free conditions in an assertion only
lint_off -rule SYNCASYNCNET -file "*bz_tmr_reg.sv"

// package constants are shared by all units, so not every one is used by every build
lint_off -rule UNUSEDPARAM -file "*bz_pkg.sv"

// the weight store's reset synchronizer samples rst_ni on the clock by design, so its assertion waits for an edge
lint_off -rule SYNCASYNCNET -file "*bz_top.sv" -match "*rst_ni*"
