rtl/crl_pkg.sv
-f rtl/common/crl_common.f
-f rtl/dispatch/crl_dispatch.f
dv/unit/dispatch/tb_crl_dispatch.sv
dv/unit/dispatch/tb_crl_dispatch_single.sv
