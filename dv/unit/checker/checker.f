+incdir+rtl/common
+incdir+dv/unit/crc
rtl/fdl_pkg.sv
rtl/common/fdl_fifo.sv
rtl/common/fdl_ram_1p.sv
rtl/fdl_crc64.sv
rtl/fdl_rx_hold_buffer.sv
rtl/fdl_rx_flit_checker.sv
dv/unit/checker/tb_fdl_rx_flit_checker.sv
