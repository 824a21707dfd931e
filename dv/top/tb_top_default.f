+define+CRL_TB_REGS_DPI
+define+CRL_TB_PROBES
+incdir+dv/common
+incdir+dv/top
-f rtl/crl_default.f
sw/crl_regs_dpi.c
dv/common/crl_tb_pkg.sv
dv/common/crl_tb_time.sv
dv/common/crl_tb_gateway.sv
dv/common/crl_tb_feed_sink.sv
dv/common/crl_tb_host_mem.sv
dv/common/crl_tb_apb.sv
dv/top/tb_top_pkg.sv
dv/top/tb_top.sv
