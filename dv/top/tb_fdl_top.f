-f rtl/fdl_top.f
+incdir+dv/tb
+incdir+dv/top
dv/tb/fdl_tb_pkg.sv
dv/tb/fdl_tb_axi_if.sv
dv/tb/fdl_tb_msg_if.sv
dv/tb/fdl_tb_apb_if.sv
dv/tb/fdl_tb_dut.sv
dv/tb/fdl_tb_phy.sv
dv/tb/fdl_tb_axi_manager.sv
dv/tb/fdl_tb_axi_memory.sv
dv/tb/fdl_tb_msg_agent.sv
dv/tb/fdl_tb_apb_driver.sv
dv/top/tb_fdl_top.sv
dv/top/fdl_tb_cover.sv
dv/top/fdl_tb_props.sv
