+define+FDL_MACROS
+incdir+rtl/common
dv/models/fakeram7_256x256.sv
dv/models/fakeram7_128x64.sv
dv/models/fakeram7_2048x39.sv
rtl/common/fdl_ram_1p.sv
dv/unit/common/tb_fdl_ram_1p.sv
