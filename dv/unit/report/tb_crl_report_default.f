+define+TB_CFG_DEFAULT
rtl/crl_pkg.sv
-f rtl/common/crl_common.f
-f rtl/report/crl_report.f
dv/unit/report/tb_crl_report.sv
