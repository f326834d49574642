+incdir+rtl/common
+incdir+build/ram_tiling
+define+INU_ASAP7_MACROS
rtl/common/inu_tile_pkg.sv
rtl/common/inu_ram_macro.sv
rtl/common/inu_regfile_macro.sv
syn/sim/fakeram_models.sv
dv/unit/ram_tiling/ram_check_1p.sv
dv/unit/ram_tiling/ram_check_1r1w.sv
