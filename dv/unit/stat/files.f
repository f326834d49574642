+incdir+rtl/common
rtl/common/inu_pkg.sv
rtl/common/inu_ram_1r1w.sv
rtl/stat/inu_stat_valid.sv
rtl/stat/inu_stat_hist.sv
rtl/stat/inu_stat_zone.sv
rtl/stat/inu_stat.sv
