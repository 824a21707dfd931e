rtl/crl_pkg.sv
rtl/common/crl_ram_1rw.sv
rtl/common/crl_fifo.sv
rtl/common/crl_rr_arb.sv
rtl/ingress/crl_ingress_pkg.sv
rtl/ingress/crl_ingress_frame.sv
rtl/ingress/crl_ingress_session.sv
rtl/ingress/crl_ingress.sv
dv/unit/ingress/tb_crl_ingress.sv
dv/unit/ingress/tb_crl_ingress_small.sv
