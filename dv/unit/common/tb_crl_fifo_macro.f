+define+SYNTHESIS
rtl/crl_pkg.sv
syn/crl_fakeram_models.sv
rtl/common/crl_ram_1r1w.sv
rtl/common/crl_fifo.sv
dv/unit/common/tb_crl_fifo.sv
dv/unit/common/tb_crl_fifo_macro.sv
