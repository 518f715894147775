+incdir+rtl/common
+incdir+dv/unit/packer
rtl/fdl_pkg.sv
rtl/common/fdl_fifo.sv
rtl/common/fdl_ram_1p.sv
rtl/fdl_crc64.sv
rtl/fdl_flit_packer.sv
rtl/fdl_flit_framer.sv
rtl/fdl_replay_buffer.sv
rtl/fdl_link_ctrl.sv
dv/unit/packer/tb_fdl_tx_link.sv
