[tasks]
prove design
cover design
unmasked

[options]
prove: mode prove
prove: depth 2
unmasked: mode bmc
unmasked: depth 8
cover: mode cover
cover: depth 20
timeout 900

[engines]
prove: smtbmc yices
unmasked: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
design: read_slang -DSYNTHESIS -I rtl/common rtl/fdl_pkg.sv rtl/fdl_rx_pkg.sv rtl/common/fdl_fifo.sv rtl/common/fdl_ram_1r1w.sv rtl/common/fdl_busy_count.sv rtl/fdl_rx_free_list.sv rtl/fdl_axi_mgr_wr.sv rtl/fdl_axi_mgr_rd.sv rtl/fdl_axi_mgr.sv fdl_axi_mgr_busy_fv.sv --top fdl_axi_mgr_busy_fv
unmasked: read_slang -DSYNTHESIS -I rtl/common rtl/fdl_pkg.sv rtl/fdl_rx_pkg.sv rtl/common/fdl_fifo.sv rtl/common/fdl_ram_1r1w.sv rtl/common/fdl_busy_count.sv rtl/fdl_rx_free_list.sv rtl/fdl_axi_mgr_wr.sv rtl/fdl_axi_mgr_rd.sv fault/fdl_axi_mgr.sv fdl_axi_mgr_busy_fv.sv --top fdl_axi_mgr_busy_fv
prep -top fdl_axi_mgr_busy_fv

[files]
rtl/fdl_pkg.sv ../../rtl/fdl_pkg.sv
rtl/fdl_rx_pkg.sv ../../rtl/fdl_rx_pkg.sv
rtl/common/fdl_assert.svh ../../rtl/common/fdl_assert.svh
rtl/common/fdl_fifo.sv ../../rtl/common/fdl_fifo.sv
rtl/common/fdl_ram_1r1w.sv ../../rtl/common/fdl_ram_1r1w.sv
rtl/common/fdl_busy_count.sv ../../rtl/common/fdl_busy_count.sv
rtl/fdl_rx_free_list.sv ../../rtl/fdl_rx_free_list.sv
rtl/fdl_axi_mgr_wr.sv ../../rtl/fdl_axi_mgr_wr.sv
rtl/fdl_axi_mgr_rd.sv ../../rtl/fdl_axi_mgr_rd.sv
rtl/fdl_axi_mgr.sv ../../rtl/fdl_axi_mgr.sv
fdl_axi_mgr_busy_fv.sv
unmasked: fault/fdl_axi_mgr.sv ../../build/formal/mgr_busy/fault_unmasked/fdl_axi_mgr.sv
