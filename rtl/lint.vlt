`verilator_config

// The disable iff clause of every assertion samples rst_n synchronously, and
// the lint check counts that as a second use of the reset. Flops only use it
// asynchronously.
lint_off -rule SYNCASYNCNET -file "*" -match "*'rst_n'*"
