+incdir+rtl/common
+incdir+build/csr
rtl/common/inu_pkg.sv
rtl/csr/inu_csr_cfg.sv
rtl/csr/inu_csr_ctx.sv
rtl/csr/inu_csr_regs.sv
rtl/csr/inu_csr_div.sv
rtl/csr/inu_csr_bus.sv
rtl/csr/inu_csr_sets_filter.sv
rtl/csr/inu_csr_sets_input.sv
rtl/csr/inu_csr.sv
