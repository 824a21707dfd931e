rtl/ingress/crl_ingress.sv
