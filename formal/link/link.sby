[tasks]
bmc
bmc_wrap wrap
cover_wrap wrap

[options]
bmc: mode bmc
bmc: depth 22
bmc_wrap: mode bmc
bmc_wrap: depth 22
cover_wrap: mode cover
cover_wrap: depth 30
timeout 900
vcd_sim on

[engines]
bmc: abc bmc3
bmc_wrap: abc bmc3
cover_wrap: smtbmc bitwuzla

[script]
bmc: read_slang -DSYNTHESIS -I rtl/common rtl/fdl_pkg.sv rtl/common/fdl_ram_1p.sv rtl/common/fdl_fifo.sv fdl_crc64_abstract.sv rtl/fdl_flit_framer.sv rtl/fdl_replay_buffer.sv rtl/fdl_rx_hold_buffer.sv rtl/fdl_rx_flit_checker.sv fdl_link_fv.sv --top fdl_link_fv
wrap: read_slang -DSYNTHESIS -G SEQ_START=1020 -I rtl/common rtl/fdl_pkg.sv rtl/common/fdl_ram_1p.sv rtl/common/fdl_fifo.sv fdl_crc64_abstract.sv rtl/fdl_flit_framer.sv rtl/fdl_replay_buffer.sv rtl/fdl_rx_hold_buffer.sv rtl/fdl_rx_flit_checker.sv fdl_link_fv.sv --top fdl_link_fv
prep -top fdl_link_fv
wrap: script seq_start.ys
memory_map

[files]
rtl/fdl_pkg.sv ../../rtl/fdl_pkg.sv
rtl/common/fdl_assert.svh ../../rtl/common/fdl_assert.svh
rtl/common/fdl_ram_1p.sv ../../rtl/common/fdl_ram_1p.sv
rtl/common/fdl_fifo.sv ../../rtl/common/fdl_fifo.sv
rtl/fdl_flit_framer.sv ../../rtl/fdl_flit_framer.sv
rtl/fdl_replay_buffer.sv ../../rtl/fdl_replay_buffer.sv
rtl/fdl_rx_hold_buffer.sv ../../rtl/fdl_rx_hold_buffer.sv
rtl/fdl_rx_flit_checker.sv ../../rtl/fdl_rx_flit_checker.sv
fdl_crc64_abstract.sv
fdl_link_fv.sv
seq_start.ys
