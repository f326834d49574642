# Both registers leave the matching, so that one partition holds them in both designs and the
# proof has to find the invariant that past_eol_q counts only while in_line_q is set. Induction
# proves every partition, and PDR stays as the fallback for one that induction cannot close.
[gold]
read_slang -I @GOLD@/rtl/common @GOLD@/rtl/common/inu_pkg.sv @GOLD@/rtl/rx/inu_rx_exposure.sv --top inu_rx_exposure
prep -top inu_rx_exposure

[gate]
read_slang -I @GATE@/rtl/common @GATE@/rtl/common/inu_pkg.sv @GATE@/rtl/rx/inu_rx_exposure.sv --top inu_rx_exposure
prep -top inu_rx_exposure

[match inu_rx_exposure]
gold-nomatch past_eol_q
gate-nomatch past_eol_q
gold-nomatch past_eol_d
gate-nomatch past_eol_d
gold-nomatch in_line_q
gate-nomatch in_line_q
gold-nomatch in_line_d
gate-nomatch in_line_d

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
depth 20
engine abc pdr
