+incdir+rtl/common
rtl/fdl_pkg.sv
rtl/common/fdl_ram_1r1w.sv
rtl/common/fdl_rr_arb.sv
rtl/common/fdl_fifo.sv
rtl/fdl_msg_port.sv
dv/unit/periphery/tb_fdl_msg_port.sv
