rtl/sequencer/crl_sequencer_port.sv
rtl/sequencer/crl_sequencer_node.sv
rtl/sequencer/crl_sequencer.sv
