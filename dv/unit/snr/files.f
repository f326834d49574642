rtl/common/inu_pkg.sv
+incdir+rtl/common
rtl/common/inu_ram_1p.sv
rtl/common/inu_expand.sv
rtl/snr/inu_snr_rows.sv
rtl/snr/inu_snr_win.sv
rtl/snr/inu_snr_range.sv
rtl/snr/inu_snr_wgt.sv
rtl/snr/inu_snr_norm.sv
rtl/snr/inu_snr_front.sv
rtl/snr/inu_snr_mean.sv
rtl/snr/inu_snr.sv
