rtl/crl_pkg.sv
-f rtl/common/crl_common.f
-f rtl/dispatch/crl_dispatch.f
formal/dispatch/crl_formal_dispatch.sv
dv/unit/dispatch/tb_crl_dispatch_props.sv
