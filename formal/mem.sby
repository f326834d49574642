[tasks]
safety
progress
cover
readycover

[options]
safety: mode prove
safety: depth 4

progress: mode prove
progress: depth 6

cover: mode cover
cover: depth 40

readycover: mode cover
readycover: depth 40

[engines]
smtbmc yices

[script]
safety: read_slang -DSYNTHESIS -DFORMAL -I. inu_pkg.sv inu_fifo.sv inu_mem.sv inu_fv_mem.sv --top inu_fv_mem -G PROGRESS=0
progress: read_slang -DSYNTHESIS -DFORMAL -I. inu_pkg.sv inu_fifo.sv inu_mem.sv inu_fv_mem.sv --top inu_fv_mem -G PROGRESS=1
cover: read_slang -DSYNTHESIS -DFORMAL -I. inu_pkg.sv inu_fifo.sv inu_mem.sv inu_fv_mem.sv --top inu_fv_mem -G PROGRESS=0
readycover: read_slang -DSYNTHESIS -DFORMAL -I. inu_pkg.sv inu_fifo.sv inu_mem.sv inu_fv_mem.sv --top inu_fv_mem -G PROGRESS=1
prep -top inu_fv_mem

[files]
../rtl/common/inu_assert.svh
../rtl/common/inu_pkg.sv
../rtl/common/inu_fifo.sv
../rtl/mem/inu_mem.sv
inu_fv_mem.sv
