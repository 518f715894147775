`verilator_config
// Line and branch coverage on the RTL only, and the top-level cover points
coverage_off -file "dv/*"
coverage_on -file "dv/top/fdl_tb_cover.sv"
