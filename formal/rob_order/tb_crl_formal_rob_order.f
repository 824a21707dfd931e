+incdir+formal/release_order
rtl/crl_pkg.sv
rtl/common/crl_fifo.sv
rtl/journal/crl_journal_rob.sv
formal/rob_order/crl_formal_rob_order.sv
formal/rob_order/tb_crl_formal_rob_order.sv
