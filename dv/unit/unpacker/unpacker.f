+incdir+rtl/common
rtl/fdl_pkg.sv
rtl/fdl_unpacker_pkg.sv
rtl/common/fdl_fifo.sv
rtl/fdl_tlp_hdr_decode.sv
rtl/fdl_tlp_flit_decode.sv
rtl/fdl_tlp_start_find.sv
rtl/fdl_tlp_plan.sv
rtl/fdl_tlp_extract.sv
rtl/fdl_tlp_unpacker.sv
dv/unit/unpacker/tb_fdl_tlp_unpacker.sv
