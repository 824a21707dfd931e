+define+TB_CFG_LEAN
rtl/crl_pkg.sv
-f rtl/common/crl_common.f
-f rtl/control/crl_control.f
sw/crl_regs_dpi.c
dv/unit/control/tb_crl_control.sv
