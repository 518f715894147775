`verilator_config

// The testbench adds 32-bit offsets and function numbers to 64-bit addresses,
// where the zero extension is what is meant.
lint_off -rule WIDTHEXPAND -file "*dv/unit/inbound/tb_fdl_inbound.sv"
lint_off -rule WIDTHTRUNC -file "*dv/unit/inbound/tb_fdl_inbound.sv"
