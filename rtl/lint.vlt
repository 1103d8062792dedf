`verilator_config

// the tmr voter checks its copies under reset-free conditions in an assertion only
lint_off -rule SYNCASYNCNET -file "*bz_tmr_reg.sv"

// package constants are shared by all units, so not every one is used by every build
lint_off -rule UNUSEDPARAM -file "*bz_pkg.sv"

// rst_ni clears the main reset synchronizers at once, and the weight store's synchronizer samples it on the clock by design
lint_off -rule SYNCASYNCNET -file "*bz_top.sv" -match "*rst_ni*"

// package functions take the whole configuration or shape struct and read a field of it
lint_off -rule UNUSEDSIGNAL -file "*bz_pkg.sv" -match "*function variable*'cfg'*"
lint_off -rule UNUSEDSIGNAL -file "*bz_pkg.sv" -match "*function variable*'shape'*"
