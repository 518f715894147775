[tasks]
bmc
cover
findings

[options]
bmc: mode bmc
bmc: depth 32
findings: mode cover
findings: depth 30
cover: mode cover
cover: depth 16
bmc: timeout 900
cover: timeout 900
findings: timeout 2400
findings: vcd_sim on

[engines]
bmc: smtbmc bitwuzla
findings: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
bmc: read_slang -DSYNTHESIS -I rtl/common -f files.f fdl_dma_busy_fv.sv --top fdl_dma_busy_fv
cover: read_slang -DSYNTHESIS -I rtl/common -f files.f fdl_dma_busy_fv.sv --top fdl_dma_busy_fv
findings: read_slang -DSYNTHESIS -I rtl/common -f files.f fdl_dma_busy_fv.sv -G TagWait=0 -G Findings=1 --top fdl_dma_busy_fv
prep -top fdl_dma_busy_fv
memory_map
opt -fast

[files]
files.f
rtl ../../rtl
fdl_dma_pkg.sv ../../build/formal/dma_busy/fdl_dma_pkg.sv
fdl_dma_write.sv ../../build/formal/dma_busy/fdl_dma_write.sv
fdl_dma_busy_fv.sv
