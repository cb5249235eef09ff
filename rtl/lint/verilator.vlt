`verilator_config

// Assertions read the reset in disable iff, and Verilator counts that as a
// synchronous use of a reset that the flops take asynchronously.
lint_off -rule SYNCASYNCNET -file "*" -match "*rst*"

// The packages hold constants for both builds and for the testbench, so each
// build leaves some of them unused.
lint_off -rule UNUSEDPARAM -file "*rtl/mrg_*pkg.sv"
