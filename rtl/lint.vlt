`verilator_config

// The disable iff clause of every assertion samples rst_n synchronously, and
// the lint check counts that as a second use of the reset. Flops only use it
// asynchronously.
lint_off -rule SYNCASYNCNET -file "*" -match "*'rst_n'*"

// The package carries the whole NVMe encoding and register map shared with
// software and the testbench, and not every constant is used by the RTL of one
// build.
lint_off -rule UNUSEDPARAM -file "*rtl/sx_pkg.sv"
