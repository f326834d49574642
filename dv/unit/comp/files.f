rtl/common/inu_pkg.sv
+incdir+rtl/common
rtl/common/inu_comp.sv
rtl/common/inu_expand.sv
