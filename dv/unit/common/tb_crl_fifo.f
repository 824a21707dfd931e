rtl/crl_pkg.sv
rtl/common/crl_fifo.sv
dv/unit/common/tb_crl_fifo.sv
