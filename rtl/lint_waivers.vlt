`verilator_config

// Package constants are shared by every unit, so a build of one module or a
// subset of units leaves some of them unused.
lint_off -rule UNUSEDPARAM -file "*qae_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*qae_lib_pkg.sv"

// The assertion macros read the asynchronous reset in disable iff, and lint
// counts that as a synchronous use of the reset net.
lint_off -rule SYNCASYNCNET -file "*" -match "*async: '*rst*"

// qae_spill borrows the decode lanes, so its build leaves the page decoder's
// other package constants unused.
lint_off -rule UNUSEDPARAM -file "*qae_pagedec_pkg.sv"

// qae_rungen uses the merge node alone, so its build leaves the prefetch
// constants of the merge package unused.
lint_off -rule UNUSEDPARAM -file "*qae_merge_pkg.sv"
