# The submodules are the same text in both designs and stay black boxes.
[gold]
read_slang -D SYNTHESIS --best-effort-hierarchy -I @GOLD@/rtl/common @GOLD@/rtl/common/inu_pkg.sv @GOLD@/rtl/common/inu_ram_1p.sv @GOLD@/rtl/common/inu_expand.sv @GOLD@/rtl/snr/inu_snr_rows.sv @GOLD@/rtl/snr/inu_snr_win.sv @GOLD@/rtl/snr/inu_snr_range.sv @GOLD@/rtl/snr/inu_snr_front.sv --top inu_snr_front
blackbox inu_snr_rows* inu_snr_win* inu_snr_range* inu_expand*
prep -top inu_snr_front

[gate]
read_slang -D SYNTHESIS --best-effort-hierarchy -I @GATE@/rtl/common @GATE@/rtl/common/inu_pkg.sv @GATE@/rtl/common/inu_ram_1p.sv @GATE@/rtl/common/inu_expand.sv @GATE@/rtl/snr/inu_snr_rows.sv @GATE@/rtl/snr/inu_snr_win.sv @GATE@/rtl/snr/inu_snr_range.sv @GATE@/rtl/snr/inu_snr_front.sv --top inu_snr_front
blackbox inu_snr_rows* inu_snr_win* inu_snr_range* inu_expand*
prep -top inu_snr_front

[strategy sat]
use sat
depth 5
