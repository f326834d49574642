[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 8

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS -DFORMAL -I. inu_pkg.sv inu_csr_ctx.sv inu_fv_csr_ctx.sv --top inu_fv_csr_ctx
prep -top inu_fv_csr_ctx

[files]
../rtl/common/inu_assert.svh
../rtl/common/inu_pkg.sv
../rtl/csr/inu_csr_ctx.sv
inu_fv_csr_ctx.sv
