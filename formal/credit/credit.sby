[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 26
cover: mode cover
cover: depth 27
timeout 900
vcd_sim on

[engines]
bmc: abc bmc3
cover: smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -I rtl/common rtl/fdl_pkg.sv rtl/fdl_credit_pkg.sv rtl/fdl_credit_tx.sv rtl/fdl_credit_rx.sv fdl_credit_fv.sv --top fdl_credit_fv
prep -top fdl_credit_fv

[files]
rtl/fdl_pkg.sv ../../rtl/fdl_pkg.sv
rtl/fdl_credit_pkg.sv ../../rtl/fdl_credit_pkg.sv
rtl/fdl_credit_tx.sv ../../rtl/fdl_credit_tx.sv
rtl/fdl_credit_rx.sv ../../rtl/fdl_credit_rx.sv
rtl/common/fdl_assert.svh ../../rtl/common/fdl_assert.svh
fdl_credit_fv.sv
