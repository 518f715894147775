[tasks]
bmc
cover
cover_long
straddle
posted

[options]
bmc: mode bmc
bmc: depth 16
cover: mode cover
cover: depth 18
cover_long: mode cover
cover_long: depth 21
straddle: mode bmc
straddle: depth 17
bmc: timeout 3600
cover: timeout 1800
cover_long: timeout 3600
straddle: timeout 2400
posted: mode bmc
posted: depth 16
posted: timeout 900
vcd_sim on

[engines]
bmc: smtbmc yices
cover: smtbmc bitwuzla
cover_long: smtbmc bitwuzla
straddle: smtbmc bitwuzla
posted: smtbmc bitwuzla

[script]
bmc: read_slang -DSYNTHESIS -I rtl/common rtl/fdl_pkg.sv rtl/fdl_unpacker_pkg.sv rtl/common/fdl_fifo.sv rtl/fdl_flit_packer.sv rtl/fdl_tlp_hdr_decode.sv rtl/fdl_tlp_flit_decode.sv rtl/fdl_tlp_start_find.sv rtl/fdl_tlp_plan.sv rtl/fdl_tlp_extract.sv rtl/fdl_tlp_unpacker.sv fdl_tlp_path_fv.sv --top fdl_tlp_path_fv
cover: read_slang -DSYNTHESIS -I rtl/common rtl/fdl_pkg.sv rtl/fdl_unpacker_pkg.sv rtl/common/fdl_fifo.sv rtl/fdl_flit_packer.sv rtl/fdl_tlp_hdr_decode.sv rtl/fdl_tlp_flit_decode.sv rtl/fdl_tlp_start_find.sv rtl/fdl_tlp_plan.sv rtl/fdl_tlp_extract.sv rtl/fdl_tlp_unpacker.sv fdl_tlp_path_fv.sv --top fdl_tlp_path_fv
cover_long: read_slang -DSYNTHESIS -DCOVER_LONG -I rtl/common rtl/fdl_pkg.sv rtl/fdl_unpacker_pkg.sv rtl/common/fdl_fifo.sv rtl/fdl_flit_packer.sv rtl/fdl_tlp_hdr_decode.sv rtl/fdl_tlp_flit_decode.sv rtl/fdl_tlp_start_find.sv rtl/fdl_tlp_plan.sv rtl/fdl_tlp_extract.sv rtl/fdl_tlp_unpacker.sv fdl_tlp_path_fv.sv --top fdl_tlp_path_fv
straddle: read_slang -DSYNTHESIS -I rtl/common rtl/fdl_pkg.sv rtl/fdl_unpacker_pkg.sv rtl/common/fdl_fifo.sv rtl/fdl_flit_packer.sv rtl/fdl_tlp_hdr_decode.sv rtl/fdl_tlp_flit_decode.sv rtl/fdl_tlp_start_find.sv fault_straddle/fdl_tlp_plan.sv rtl/fdl_tlp_extract.sv rtl/fdl_tlp_unpacker.sv fdl_tlp_path_fv.sv --top fdl_tlp_path_fv
posted: read_slang -DSYNTHESIS -I rtl/common rtl/fdl_pkg.sv rtl/fdl_unpacker_pkg.sv rtl/common/fdl_fifo.sv rtl/fdl_flit_packer.sv rtl/fdl_tlp_hdr_decode.sv rtl/fdl_tlp_flit_decode.sv rtl/fdl_tlp_start_find.sv fault_posted/fdl_tlp_plan.sv rtl/fdl_tlp_extract.sv rtl/fdl_tlp_unpacker.sv fdl_tlp_path_fv.sv --top fdl_tlp_path_fv
prep -top fdl_tlp_path_fv
memory_map
setundef -undriven -anyseq

[files]
rtl/fdl_pkg.sv ../../rtl/fdl_pkg.sv
rtl/fdl_unpacker_pkg.sv ../../rtl/fdl_unpacker_pkg.sv
rtl/common/fdl_assert.svh ../../rtl/common/fdl_assert.svh
rtl/common/fdl_fifo.sv ../../rtl/common/fdl_fifo.sv
rtl/fdl_flit_packer.sv ../../rtl/fdl_flit_packer.sv
rtl/fdl_tlp_hdr_decode.sv ../../rtl/fdl_tlp_hdr_decode.sv
rtl/fdl_tlp_flit_decode.sv ../../rtl/fdl_tlp_flit_decode.sv
rtl/fdl_tlp_start_find.sv ../../rtl/fdl_tlp_start_find.sv
rtl/fdl_tlp_plan.sv ../../rtl/fdl_tlp_plan.sv
rtl/fdl_tlp_extract.sv ../../rtl/fdl_tlp_extract.sv
rtl/fdl_tlp_unpacker.sv ../../rtl/fdl_tlp_unpacker.sv
fdl_tlp_path_fv.sv
straddle: fault_straddle/fdl_tlp_plan.sv ../../build/formal/tlp_path/fault_straddle/fdl_tlp_plan.sv
posted: fault_posted/fdl_tlp_plan.sv ../../build/formal/tlp_path/fault_posted/fdl_tlp_plan.sv
