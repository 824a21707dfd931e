+incdir+formal/release_order
rtl/crl_pkg.sv
rtl/common/crl_ram_1r1w.sv
rtl/common/crl_fifo.sv
rtl/order_pool/crl_order_pool_free.sv
formal/free_list/crl_formal_free_list.sv
formal/free_list/tb_crl_formal_free_list.sv
