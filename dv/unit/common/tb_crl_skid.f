rtl/crl_pkg.sv
rtl/common/crl_skid.sv
dv/unit/common/tb_crl_skid.sv
