`verilator_config

// The assertion macros read the reset in disable iff, which Verilator counts as a
// synchronous use of a signal that also resets flops asynchronously.
lint_off -rule SYNCASYNCNET -file "*" -match "*'rst_ni'"
lint_off -rule SYNCASYNCNET -file "*" -match "*'preset_ni'"

// The package helpers take whole headers and read only the fields they need, and
// some package constants describe the wire format without being used by the RTL.
lint_off -rule UNUSEDSIGNAL -file "*/fdl_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/fdl_pkg.sv"
