`verilator_config

// The testbench counts cycles in 64 bits and mixes them with 32-bit draws and indices.
lint_off -rule WIDTHEXPAND -file "*dv/unit/atc/tb_fdl_atc.sv"
lint_off -rule WIDTHTRUNC -file "*dv/unit/atc/tb_fdl_atc.sv"
