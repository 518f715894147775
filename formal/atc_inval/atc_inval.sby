[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 30
cover: mode cover
cover: depth 24
timeout 900

[engines]
bmc: abc bmc3
cover: smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -I rtl/common rtl/fdl_pkg.sv rtl/fdl_atc_pkg.sv rtl/fdl_atc_inval.sv fdl_atc_inval_fv.sv --top fdl_atc_inval_fv
prep -top fdl_atc_inval_fv

[files]
rtl/fdl_pkg.sv ../../rtl/fdl_pkg.sv
rtl/fdl_atc_pkg.sv ../../rtl/fdl_atc_pkg.sv
rtl/common/fdl_assert.svh ../../rtl/common/fdl_assert.svh
rtl/fdl_atc_inval.sv ../../rtl/fdl_atc_inval.sv
fdl_atc_inval_fv.sv
