# zone_q is read only in ST_STAT, and the step into ST_STAT always loads it, so its reset value
# never reaches an output. The state and zone registers leave the matching, so that one
# partition holds both of them in both designs. The submodules are the same text in both
# designs and stay black boxes.
[gold]
read_slang -D SYNTHESIS --best-effort-hierarchy -I @GOLD@/rtl/common @GOLD@/rtl/common/inu_pkg.sv @GOLD@/rtl/csr/inu_csr_cfg.sv @GOLD@/rtl/csr/inu_csr_ctx.sv @GOLD@/rtl/csr/inu_csr_regs.sv @GOLD@/rtl/csr/inu_csr_div.sv @GOLD@/rtl/csr/inu_csr_bus.sv --top inu_csr_bus
blackbox inu_csr_cfg* inu_csr_ctx* inu_csr_regs* inu_csr_div*
prep -top inu_csr_bus

[gate]
read_slang -D SYNTHESIS --best-effort-hierarchy -I @GATE@/rtl/common @GATE@/rtl/common/inu_pkg.sv @GATE@/rtl/csr/inu_csr_cfg.sv @GATE@/rtl/csr/inu_csr_ctx.sv @GATE@/rtl/csr/inu_csr_regs.sv @GATE@/rtl/csr/inu_csr_div.sv @GATE@/rtl/csr/inu_csr_bus.sv --top inu_csr_bus
blackbox inu_csr_cfg* inu_csr_ctx* inu_csr_regs* inu_csr_div*
prep -top inu_csr_bus

[match inu_csr_bus]
gold-nomatch zone_q
gate-nomatch zone_q
gold-nomatch zone_d
gate-nomatch zone_d
gold-nomatch state_q
gate-nomatch state_q
gold-nomatch state_d
gate-nomatch state_d

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
depth 20
engine abc pdr
