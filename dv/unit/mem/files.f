+incdir+rtl/common
rtl/common/inu_pkg.sv
rtl/common/inu_fifo.sv
rtl/mem/inu_mem.sv
