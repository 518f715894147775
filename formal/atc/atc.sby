[tasks]
bmc
cover
bmc_link

[options]
bmc: mode bmc
bmc: depth 32
cover: mode cover
cover: depth 32
bmc_link: mode bmc
bmc_link: depth 32
timeout 3600
vcd_sim on

[engines]
bmc: abc bmc3
cover: smtbmc bitwuzla
bmc_link: abc bmc3

[script]
bmc: read_slang -DSYNTHESIS -I rtl/common -f files.f fdl_atc_fv.sv --top fdl_atc_fv
cover: read_slang -DSYNTHESIS -I rtl/common -f files.f fdl_atc_fv.sv --top fdl_atc_fv
bmc_link: read_slang -DSYNTHESIS -I rtl/common -f files.f fdl_atc_fv.sv -G WithLinkDown=1 --top fdl_atc_fv
prep -top fdl_atc_fv

[files]
files.f
rtl/fdl_pkg.sv ../../rtl/fdl_pkg.sv
rtl/fdl_atc_pkg.sv ../../rtl/fdl_atc_pkg.sv
rtl/common/fdl_assert.svh ../../rtl/common/fdl_assert.svh
rtl/common/fdl_fifo.sv ../../rtl/common/fdl_fifo.sv
rtl/common/fdl_busy_count.sv ../../rtl/common/fdl_busy_count.sv
rtl/common/fdl_ram_1p.sv ../../rtl/common/fdl_ram_1p.sv
rtl/common/fdl_rr_arb.sv ../../rtl/common/fdl_rr_arb.sv
rtl/fdl_atc_tags.sv ../../rtl/fdl_atc_tags.sv
rtl/fdl_atc_slots.sv ../../rtl/fdl_atc_slots.sv
rtl/fdl_atc_waiters.sv ../../rtl/fdl_atc_waiters.sv
rtl/fdl_atc_inval.sv ../../rtl/fdl_atc_inval.sv
rtl/fdl_atc_errors.sv ../../rtl/fdl_atc_errors.sv
rtl/fdl_atc_result.sv ../../rtl/fdl_atc_result.sv
rtl/fdl_atc.sv ../../rtl/fdl_atc.sv
fdl_atc_fv.sv
