# Assertions are dropped on reading, while their bookkeeping nets stay in the netlist.
# The submodules are the same text in both designs and stay black boxes.
[gold]
read_slang --best-effort-hierarchy -I @GOLD@/rtl/common @GOLD@/rtl/common/inu_pkg.sv @GOLD@/rtl/common/inu_fifo.sv @GOLD@/rtl/common/inu_ram_1r1w.sv @GOLD@/rtl/common/inu_comp.sv @GOLD@/rtl/common/inu_expand.sv @GOLD@/rtl/common/inu_pack.sv @GOLD@/rtl/common/inu_unpack.sv @GOLD@/rtl/tnr/inu_tnr_ramq.sv @GOLD@/rtl/tnr/inu_tnr_rd.sv @GOLD@/rtl/tnr/inu_tnr_wr.sv @GOLD@/rtl/tnr/inu_tnr_ctrl.sv --top inu_tnr_ctrl
blackbox inu_tnr_rd* inu_tnr_wr* inu_tnr_ramq* inu_fifo* inu_ram_1r1w* inu_comp* inu_expand* inu_pack* inu_unpack*
prep -top inu_tnr_ctrl

[gate]
read_slang --best-effort-hierarchy -I @GATE@/rtl/common @GATE@/rtl/common/inu_pkg.sv @GATE@/rtl/common/inu_fifo.sv @GATE@/rtl/common/inu_ram_1r1w.sv @GATE@/rtl/common/inu_comp.sv @GATE@/rtl/common/inu_expand.sv @GATE@/rtl/common/inu_pack.sv @GATE@/rtl/common/inu_unpack.sv @GATE@/rtl/tnr/inu_tnr_ramq.sv @GATE@/rtl/tnr/inu_tnr_rd.sv @GATE@/rtl/tnr/inu_tnr_wr.sv @GATE@/rtl/tnr/inu_tnr_ctrl.sv --top inu_tnr_ctrl
blackbox inu_tnr_rd* inu_tnr_wr* inu_tnr_ramq* inu_fifo* inu_ram_1r1w* inu_comp* inu_expand* inu_pack* inu_unpack*
prep -top inu_tnr_ctrl

[strategy sat]
use sat
depth 5
