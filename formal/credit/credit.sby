[tasks]
bmc design
cover design
headroom

[options]
bmc: mode bmc
bmc: depth 27
cover: mode cover
cover: depth 34
headroom: mode bmc
headroom: depth 27
timeout 900
vcd_sim on

[engines]
bmc: abc bmc3
cover: smtbmc bitwuzla
headroom: smtbmc bitwuzla

[script]
design: read_slang -DSYNTHESIS -I rtl/common rtl/fdl_pkg.sv rtl/fdl_credit_pkg.sv rtl/fdl_credit_tx.sv rtl/fdl_credit_rx.sv fdl_credit_fv.sv --top fdl_credit_fv
headroom: read_slang -DSYNTHESIS -I rtl/common rtl/fdl_pkg.sv rtl/fdl_credit_pkg.sv fault/fdl_credit_tx.sv rtl/fdl_credit_rx.sv fdl_credit_fv.sv --top fdl_credit_fv
prep -top fdl_credit_fv

[files]
rtl/fdl_pkg.sv ../../rtl/fdl_pkg.sv
rtl/fdl_credit_pkg.sv ../../rtl/fdl_credit_pkg.sv
rtl/fdl_credit_tx.sv ../../rtl/fdl_credit_tx.sv
rtl/fdl_credit_rx.sv ../../rtl/fdl_credit_rx.sv
rtl/common/fdl_assert.svh ../../rtl/common/fdl_assert.svh
fdl_credit_fv.sv
headroom: fault/fdl_credit_tx.sv ../../build/formal/credit/fault_headroom/fdl_credit_tx.sv
