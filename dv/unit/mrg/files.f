rtl/common/inu_pkg.sv
+incdir+rtl/common
rtl/common/inu_fifo.sv
rtl/common/inu_ram_1p.sv
rtl/mrg/inu_log2q.sv
rtl/mrg/inu_mrg_metric.sv
rtl/mrg/inu_mrg_window.sv
rtl/mrg/inu_mrg_blend.sv
rtl/mrg/inu_mrg.sv
