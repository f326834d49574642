+incdir+rtl/common
rtl/common/inu_pkg.sv
rtl/common/inu_pack.sv
rtl/common/inu_unpack.sv
