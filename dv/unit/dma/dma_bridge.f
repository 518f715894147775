+incdir+rtl/common
+incdir+dv/unit/dma
rtl/fdl_pkg.sv
rtl/fdl_dma_pkg.sv
rtl/common/fdl_fifo.sv
rtl/common/fdl_rr_arb.sv
rtl/common/fdl_busy_count.sv
rtl/common/fdl_ram_1r1w.sv
rtl/fdl_dma_lookup_queue.sv
rtl/fdl_dma_read_split.sv
rtl/fdl_dma_read_table.sv
rtl/fdl_dma_read_send.sv
rtl/fdl_dma_read.sv
rtl/fdl_dma_write_lookups.sv
rtl/fdl_dma_write_retire.sv
rtl/fdl_dma_write_pick.sv
rtl/fdl_dma_write_table.sv
rtl/fdl_dma_park_lines.sv
rtl/fdl_dma_park.sv
rtl/fdl_dma_write.sv
rtl/fdl_dma_bridge.sv
dv/unit/dma/tb_fdl_dma_bridge.sv
