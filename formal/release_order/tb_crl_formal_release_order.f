+incdir+formal/release_order
rtl/crl_pkg.sv
rtl/common/crl_ram_1r1w.sv
rtl/common/crl_fifo.sv
rtl/sequencer/crl_sequencer_port.sv
rtl/sequencer/crl_sequencer_node.sv
rtl/sequencer/crl_sequencer.sv
formal/release_order/crl_formal_release_order.sv
formal/release_order/tb_crl_formal_release_order.sv
