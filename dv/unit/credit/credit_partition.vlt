`verilator_config

// The testbench adds small counts to 32-bit totals, where zero extension is meant.
lint_off -rule WIDTHEXPAND -file "*dv/unit/credit/tb_credit.sv"
