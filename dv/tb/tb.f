dv/tb/inu_tb_pkg.sv
dv/tb/inu_tb_stream_bfm.sv
dv/tb/inu_tb_apb_bfm.sv
dv/tb/inu_tb_axi_mem.sv
dv/tb/inu_tb_dram_check.sv
dv/tb/inu_tb_scoreboard.sv
dv/tb/tb_top.sv
dv/tb/inu_tb_exit.cpp
