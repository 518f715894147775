+incdir+rtl/common
rtl/fdl_pkg.sv
rtl/fdl_rx_pkg.sv
rtl/common/fdl_busy_count.sv
rtl/common/fdl_fifo.sv
rtl/common/fdl_ram_1p.sv
rtl/common/fdl_ram_1r1w.sv
rtl/common/fdl_rr_arb.sv
rtl/fdl_rx_free_list.sv
rtl/fdl_rx_engine.sv
rtl/fdl_rx_retire.sv
rtl/fdl_rx_dispatch.sv
rtl/fdl_rx_input.sv
rtl/fdl_rx_alloc.sv
rtl/fdl_rx_queues.sv
rtl/fdl_rx_hdr_store.sv
rtl/fdl_rx_line_store.sv
rtl/fdl_rx_stale.sv
rtl/fdl_rx_shares.sv
rtl/fdl_rx_held.sv
rtl/fdl_rx_buffer.sv
rtl/fdl_axi_mgr_wr.sv
rtl/fdl_axi_mgr_rd.sv
rtl/fdl_axi_mgr.sv
dv/unit/inbound/tb_fdl_inbound.sv
