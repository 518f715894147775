+incdir+rtl/common
+incdir+dv/unit/crc
rtl/fdl_pkg.sv
rtl/fdl_crc64.sv
dv/unit/crc/tb_fdl_crc64.sv
