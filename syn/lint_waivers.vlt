`verilator_config

// Assertions read rst_ni in their disable iff clause, which Verilator counts as a synchronous use
// of the asynchronous reset. No logic uses the reset synchronously through this path.
lint_off -rule SYNCASYNCNET -file "*" -match "*'rst_ni'*"

// The package holds the constants of both builds and of the register header, so some of them are
// unused in any one build.
lint_off -rule UNUSEDPARAM -file "*rtl/umt_pkg.sv"
