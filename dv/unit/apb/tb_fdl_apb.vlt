`verilator_config

// The clocks and the reset moments are drawn at run time to vary the clock ratio
lint_off -rule ZERODLY -file "*/tb_fdl_apb.sv"
