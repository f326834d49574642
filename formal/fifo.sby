[tasks]
depth4 prove
depth3 prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
depth4: read_slang -DSYNTHESIS -DFORMAL -I. inu_fifo.sv inu_fv_fifo.sv --top inu_fv_fifo -G DEPTH=4
depth3: read_slang -DSYNTHESIS -DFORMAL -I. inu_fifo.sv inu_fv_fifo.sv --top inu_fv_fifo -G DEPTH=3
cover: read_slang -DSYNTHESIS -DFORMAL -I. inu_fifo.sv inu_fv_fifo.sv --top inu_fv_fifo -G DEPTH=4
prep -top inu_fv_fifo

[files]
../rtl/common/inu_assert.svh
../rtl/common/inu_fifo.sv
inu_fv_fifo.sv
