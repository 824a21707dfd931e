rtl/crl_pkg.sv
-f rtl/common/crl_common.f
-f rtl/risk/crl_risk.f
-f rtl/instrument/crl_instrument.f
dv/unit/risk/tb_crl_risk.sv
