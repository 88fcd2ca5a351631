`verilator_config

// The reset reaches both the asynchronous flops and the disable iff of every
// assertion. Verilator counts the assertion use as a synchronous flop, so the
// warning is waived everywhere.
lint_off -rule SYNCASYNCNET

// The package holds the constants of every unit and of the testbench, so a
// build of part of the design leaves some of them unused.
lint_off -rule UNUSEDPARAM -file "*rtl/memc_pkg.sv"
