[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 13
cover: mode cover
cover: depth 13
timeout 900

[engines]
bmc: abc bmc3
cover: smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -I rtl/common rtl/fdl_pkg.sv rtl/fdl_dma_pkg.sv rtl/common/fdl_rr_arb.sv rtl/common/fdl_ram_1r1w.sv rtl/common/fdl_ram_1p.sv rtl/common/fdl_fifo.sv rtl/fdl_cpl_buffer.sv rtl/fdl_cpl_reader.sv rtl/fdl_cpl_sweep.sv rtl/fdl_cpl_ticket_queue.sv rtl/fdl_cpl_intake.sv rtl/fdl_cpl_pick.sv rtl/fdl_cpl_tracker.sv fdl_cpl_tracker_fv.sv --top fdl_cpl_tracker_fv
prep -top fdl_cpl_tracker_fv

[files]
rtl/fdl_pkg.sv ../../rtl/fdl_pkg.sv
rtl/fdl_dma_pkg.sv ../../rtl/fdl_dma_pkg.sv
rtl/common/fdl_assert.svh ../../rtl/common/fdl_assert.svh
rtl/common/fdl_rr_arb.sv ../../rtl/common/fdl_rr_arb.sv
rtl/common/fdl_ram_1r1w.sv ../../rtl/common/fdl_ram_1r1w.sv
rtl/common/fdl_ram_1p.sv ../../rtl/common/fdl_ram_1p.sv
rtl/common/fdl_fifo.sv ../../rtl/common/fdl_fifo.sv
rtl/fdl_cpl_buffer.sv ../../rtl/fdl_cpl_buffer.sv
rtl/fdl_cpl_reader.sv ../../rtl/fdl_cpl_reader.sv
rtl/fdl_cpl_sweep.sv ../../rtl/fdl_cpl_sweep.sv
rtl/fdl_cpl_ticket_queue.sv ../../rtl/fdl_cpl_ticket_queue.sv
rtl/fdl_cpl_intake.sv ../../rtl/fdl_cpl_intake.sv
rtl/fdl_cpl_pick.sv ../../rtl/fdl_cpl_pick.sv
rtl/fdl_cpl_tracker.sv ../../rtl/fdl_cpl_tracker.sv
fdl_cpl_tracker_fv.sv
