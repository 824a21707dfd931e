+incdir+formal/release_order
rtl/crl_pkg.sv
rtl/common/crl_ram_1rw.sv
rtl/common/crl_ram_1r1w.sv
rtl/common/crl_fifo.sv
-f rtl/order_pool/crl_order_pool.f
formal/link_port/crl_formal_link_port.sv
formal/link_port/tb_crl_formal_link_port.sv
