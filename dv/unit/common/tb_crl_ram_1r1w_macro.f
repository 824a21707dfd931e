+define+SYNTHESIS
rtl/crl_pkg.sv
syn/crl_fakeram_models.sv
rtl/common/crl_ram_1r1w.sv
dv/unit/common/tb_crl_ram_1r1w.sv
