rtl/ingress/crl_ingress_pkg.sv
rtl/ingress/crl_ingress_frame.sv
rtl/ingress/crl_ingress_session.sv
rtl/ingress/crl_ingress.sv
