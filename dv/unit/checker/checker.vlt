`verilator_config

// Random draws are used as conditions, and the reset is driven both by the start-up
// sequence and by the reset-in-traffic task of the testbench.
lint_off -rule WIDTHTRUNC -file "*dv/unit/checker/tb_fdl_rx_flit_checker.sv"
lint_off -rule WIDTHEXPAND -file "*dv/unit/checker/tb_fdl_rx_flit_checker.sv"
lint_off -rule MULTIDRIVEN -file "*dv/unit/checker/tb_fdl_rx_flit_checker.sv"
