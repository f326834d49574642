+incdir+rtl/common
rtl/common/inu_pkg.sv
rtl/rx/inu_rx_exposure.sv
rtl/rx/inu_rx_ingress.sv
rtl/rx/inu_rx_cond.sv
rtl/rx/inu_rx.sv
