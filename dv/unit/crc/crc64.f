+incdir+rtl/common
rtl/fdl_pkg.sv
rtl/fdl_crc64.sv
dv/unit/crc/tb_fdl_crc64.sv
