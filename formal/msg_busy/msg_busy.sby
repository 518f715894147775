[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 24
timeout 900

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS -I rtl/common rtl/fdl_pkg.sv rtl/common/fdl_fifo.sv rtl/common/fdl_ram_1r1w.sv rtl/common/fdl_rr_arb.sv rtl/fdl_msg_port.sv fdl_msg_busy_fv.sv --top fdl_msg_busy_fv
prep -top fdl_msg_busy_fv
memory_map
opt -fast

[files]
rtl/fdl_pkg.sv ../../rtl/fdl_pkg.sv
rtl/common/fdl_assert.svh ../../rtl/common/fdl_assert.svh
rtl/common/fdl_fifo.sv ../../rtl/common/fdl_fifo.sv
rtl/common/fdl_ram_1r1w.sv ../../rtl/common/fdl_ram_1r1w.sv
rtl/common/fdl_rr_arb.sv ../../rtl/common/fdl_rr_arb.sv
rtl/fdl_msg_port.sv ../../rtl/fdl_msg_port.sv
fdl_msg_busy_fv.sv
