[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 12
cover: mode cover
cover: depth 56
timeout 900

[engines]
prove: smtbmc yices
cover: smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -I rtl/common rtl/fdl_pkg.sv rtl/fdl_func_manager.sv fdl_func_reset_fv.sv --top fdl_func_reset_fv
prep -top fdl_func_reset_fv

[files]
rtl/fdl_pkg.sv ../../rtl/fdl_pkg.sv
rtl/common/fdl_assert.svh ../../rtl/common/fdl_assert.svh
rtl/fdl_func_manager.sv ../../rtl/fdl_func_manager.sv
fdl_func_reset_fv.sv
