+incdir+rtl/common
rtl/common/fdl_rr_arb.sv
dv/unit/common/tb_fdl_rr_arb.sv
