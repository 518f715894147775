+incdir+rtl/common
rtl/fdl_pkg.sv
rtl/fdl_credit_pkg.sv
rtl/fdl_credit_tx.sv
rtl/fdl_credit_rx.sv
rtl/fdl_credit_manager.sv
dv/unit/credit/tb_credit_reclaim.sv
