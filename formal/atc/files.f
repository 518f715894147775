rtl/fdl_pkg.sv
rtl/fdl_atc_pkg.sv
rtl/common/fdl_fifo.sv
rtl/common/fdl_busy_count.sv
rtl/common/fdl_ram_1p.sv
rtl/common/fdl_rr_arb.sv
rtl/fdl_atc_tags.sv
rtl/fdl_atc_slots.sv
rtl/fdl_atc_waiters.sv
rtl/fdl_atc_inval.sv
rtl/fdl_atc_errors.sv
rtl/fdl_atc_result.sv
rtl/fdl_atc.sv
