+incdir+rtl/common
rtl/common/inu_pkg.sv
rtl/common/inu_fifo.sv
rtl/common/inu_ram_1p.sv
rtl/common/inu_ram_1r1w.sv
rtl/common/inu_pack.sv
rtl/common/inu_unpack.sv
rtl/stg/inu_stg_wr.sv
rtl/stg/inu_stg_queue.sv
rtl/stg/inu_stg_rd.sv
rtl/stg/inu_stg_sfifo.sv
rtl/stg/inu_stg_join.sv
rtl/stg/inu_stg.sv
dv/unit/stg/tb_inu_stg.sv
