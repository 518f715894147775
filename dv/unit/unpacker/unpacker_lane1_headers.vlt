`verilator_config

// Random draws are used as conditions, and counts are added to wider totals.
lint_off -rule WIDTHTRUNC -file "*dv/unit/unpacker/tb_fdl_tlp_unpacker.sv"
lint_off -rule WIDTHEXPAND -file "*dv/unit/unpacker/tb_fdl_tlp_unpacker.sv"
lint_off -rule MULTIDRIVEN -file "*dv/unit/unpacker/tb_fdl_tlp_unpacker.sv"
