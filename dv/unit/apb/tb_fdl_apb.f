+incdir+rtl/common
rtl/fdl_pkg.sv
rtl/common/fdl_sync.sv
rtl/fdl_apb_bridge.sv
rtl/fdl_reg_file.sv
rtl/fdl_err_log.sv
rtl/fdl_err_unit.sv
dv/unit/apb/tb_fdl_apb.sv
