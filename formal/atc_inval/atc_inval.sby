[tasks]
bmc
cover
bmc_link
cover_link

[options]
bmc: mode bmc
bmc: depth 30
cover: mode cover
cover: depth 24
bmc_link: mode bmc
bmc_link: depth 14
cover_link: mode cover
cover_link: depth 24
timeout 900

[engines]
bmc: abc bmc3
cover: smtbmc bitwuzla
bmc_link: abc bmc3
cover_link: smtbmc bitwuzla

[script]
bmc: read_slang -DSYNTHESIS -I rtl/common rtl/fdl_pkg.sv rtl/fdl_atc_pkg.sv rtl/fdl_atc_inval.sv fdl_atc_inval_fv.sv --top fdl_atc_inval_fv
cover: read_slang -DSYNTHESIS -I rtl/common rtl/fdl_pkg.sv rtl/fdl_atc_pkg.sv rtl/fdl_atc_inval.sv fdl_atc_inval_fv.sv --top fdl_atc_inval_fv
bmc_link: read_slang -DSYNTHESIS -I rtl/common rtl/fdl_pkg.sv rtl/fdl_atc_pkg.sv rtl/fdl_atc_inval.sv fdl_atc_inval_fv.sv -G WithLinkDown=1 --top fdl_atc_inval_fv
cover_link: read_slang -DSYNTHESIS -I rtl/common rtl/fdl_pkg.sv rtl/fdl_atc_pkg.sv rtl/fdl_atc_inval.sv fdl_atc_inval_fv.sv -G WithLinkDown=1 --top fdl_atc_inval_fv
prep -top fdl_atc_inval_fv

[files]
rtl/fdl_pkg.sv ../../rtl/fdl_pkg.sv
rtl/fdl_atc_pkg.sv ../../rtl/fdl_atc_pkg.sv
rtl/common/fdl_assert.svh ../../rtl/common/fdl_assert.svh
rtl/fdl_atc_inval.sv ../../rtl/fdl_atc_inval.sv
fdl_atc_inval_fv.sv
