[tasks]
prove
cover
lookups

[options]
prove: mode prove
prove: depth 4
lookups: mode prove
cover: mode cover
cover: depth 20
~lookups: timeout 900
lookups: timeout 2400
vcd_sim on

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla
lookups: abc pdr

[script]
~lookups: read_slang -DSYNTHESIS -I rtl/common -f files.f fdl_atc_busy_fv.sv --top fdl_atc_busy_fv
lookups: read_slang -DSYNTHESIS -I rtl/common -f files.f fdl_atc_busy_fv.sv -G CheckLookups=1 --top fdl_atc_busy_fv
prep -top fdl_atc_busy_fv

[files]
files.f ../atc/files.f
rtl ../../rtl
fdl_atc_busy_fv.sv
