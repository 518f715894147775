[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 24
cover: mode cover
cover: depth 24
timeout 900

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS -I rtl/common rtl/fdl_pkg.sv rtl/fdl_rx_pkg.sv rtl/common/fdl_fifo.sv rtl/common/fdl_busy_count.sv rtl/fdl_rx_input.sv rtl/fdl_rx_alloc.sv rtl/fdl_rx_retire.sv rtl/fdl_rx_dispatch.sv fdl_rxb_busy_fv.sv --top fdl_rxb_busy_fv
prep -top fdl_rxb_busy_fv
memory_map
opt -fast

[files]
rtl/fdl_pkg.sv ../../rtl/fdl_pkg.sv
rtl/fdl_rx_pkg.sv ../../rtl/fdl_rx_pkg.sv
rtl/common/fdl_assert.svh ../../rtl/common/fdl_assert.svh
rtl/common/fdl_fifo.sv ../../rtl/common/fdl_fifo.sv
rtl/common/fdl_busy_count.sv ../../rtl/common/fdl_busy_count.sv
rtl/fdl_rx_input.sv ../../rtl/fdl_rx_input.sv
rtl/fdl_rx_alloc.sv ../../rtl/fdl_rx_alloc.sv
rtl/fdl_rx_retire.sv ../../rtl/fdl_rx_retire.sv
rtl/fdl_rx_dispatch.sv ../../rtl/fdl_rx_dispatch.sv
fdl_rxb_busy_fv.sv
