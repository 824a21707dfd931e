rtl/crl_pkg.sv
rtl/common/crl_mul32.sv
dv/unit/common/tb_crl_mul32.sv
