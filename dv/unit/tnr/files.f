+incdir+rtl/common
rtl/common/inu_pkg.sv
rtl/common/inu_fifo.sv
rtl/common/inu_ram_1r1w.sv
rtl/common/inu_comp.sv
rtl/common/inu_expand.sv
rtl/common/inu_pack.sv
rtl/common/inu_unpack.sv
rtl/tnr/inu_tnr_ramq.sv
rtl/tnr/inu_tnr_rd.sv
rtl/tnr/inu_tnr_wr.sv
rtl/tnr/inu_tnr_front.sv
rtl/tnr/inu_tnr_back.sv
rtl/tnr/inu_tnr_ctrl.sv
rtl/tnr/inu_tnr.sv
