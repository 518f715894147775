+incdir+rtl/common
rtl/common/fdl_ram_1r1w.sv
dv/unit/common/tb_fdl_ram_1r1w.sv
