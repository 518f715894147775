+incdir+rtl/common
rtl/common/fdl_sync.sv
dv/unit/common/tb_fdl_sync.sv
