[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 11
cover: mode cover
cover: depth 16
timeout 900

[engines]
bmc: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -I rtl/common -f files.f fdl_txq_busy_fv.sv --top fdl_txq_busy_fv
prep -top fdl_txq_busy_fv
memory_map
opt -fast

[files]
files.f
rtl ../../rtl
fdl_txq_pkg.sv ../../build/formal/txq_busy/fdl_txq_pkg.sv
fdl_txq_busy_fv.sv
