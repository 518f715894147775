+incdir+rtl/common
rtl/fdl_pkg.sv
rtl/fdl_dma_pkg.sv
rtl/common/fdl_fifo.sv
rtl/common/fdl_ram_1p.sv
rtl/common/fdl_ram_1r1w.sv
rtl/common/fdl_rr_arb.sv
rtl/fdl_cpl_ticket_queue.sv
rtl/fdl_cpl_buffer.sv
rtl/fdl_cpl_reader.sv
rtl/fdl_cpl_sweep.sv
rtl/fdl_cpl_intake.sv
rtl/fdl_cpl_pick.sv
rtl/fdl_cpl_tracker.sv
dv/unit/cpl_tracker/tb_fdl_cpl_tracker.sv
