rtl/crl_pkg.sv
rtl/common/crl_fifo.sv
rtl/sequencer/crl_sequencer_port.sv
rtl/sequencer/crl_sequencer_node.sv
rtl/sequencer/crl_sequencer.sv
dv/unit/sequencer/tb_crl_sequencer.sv
dv/unit/sequencer/tb_crl_sequencer_large.sv
dv/unit/sequencer/tb_crl_sequencer_small.sv
