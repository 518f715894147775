`verilator_config

// The assertion macros read the reset in disable iff, which Verilator counts as a
// synchronous use of a signal that also resets flops asynchronously.
lint_off -rule SYNCASYNCNET -file "*" -match "*'rst_ni'"
lint_off -rule SYNCASYNCNET -file "*" -match "*'preset_ni'"
