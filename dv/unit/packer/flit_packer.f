+incdir+rtl/common
+incdir+dv/unit/packer
rtl/fdl_pkg.sv
rtl/fdl_flit_packer.sv
dv/unit/packer/tb_fdl_flit_packer.sv
