rtl/crl_pkg.sv
rtl/common/crl_rr_arb.sv
dv/unit/common/tb_crl_rr_arb.sv
