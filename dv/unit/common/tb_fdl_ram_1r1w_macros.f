+define+FDL_MACROS
+incdir+rtl/common
dv/models/fakeregfile_128x64.sv
rtl/common/fdl_ram_1r1w.sv
dv/unit/common/tb_fdl_ram_1r1w.sv
