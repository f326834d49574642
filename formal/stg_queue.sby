[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 12

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS -DFORMAL -I. inu_pkg.sv inu_stg_queue.sv inu_fv_stg_queue.sv --top inu_fv_stg_queue
prep -top inu_fv_stg_queue

[files]
../rtl/common/inu_assert.svh
../rtl/common/inu_pkg.sv
../rtl/stg/inu_stg_queue.sv
inu_fv_stg_queue.sv
