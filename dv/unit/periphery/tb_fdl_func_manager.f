+incdir+rtl/common
+incdir+dv/tb
rtl/fdl_pkg.sv
rtl/fdl_func_manager.sv
dv/unit/periphery/tb_fdl_func_manager.sv
