+incdir+rtl/common
rtl/common/fdl_ram_1p.sv
dv/unit/common/tb_fdl_ram_1p.sv
