+incdir+rtl/common
rtl/common/fdl_fifo.sv
dv/unit/common/tb_fdl_fifo.sv
