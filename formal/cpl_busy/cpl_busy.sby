[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 12
cover: mode cover
cover: depth 40
timeout 900

[engines]
prove: smtbmc yices
cover: smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -I rtl/common rtl/fdl_pkg.sv rtl/common/fdl_ram_1r1w.sv rtl/fdl_cpl_sweep.sv fdl_cpl_busy_fv.sv --top fdl_cpl_busy_fv
prep -top fdl_cpl_busy_fv

[files]
rtl/fdl_pkg.sv ../../rtl/fdl_pkg.sv
rtl/common/fdl_assert.svh ../../rtl/common/fdl_assert.svh
rtl/common/fdl_ram_1r1w.sv ../../rtl/common/fdl_ram_1r1w.sv
rtl/fdl_cpl_sweep.sv ../../rtl/fdl_cpl_sweep.sv
fdl_cpl_busy_fv.sv
