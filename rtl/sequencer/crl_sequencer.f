rtl/sequencer/crl_sequencer.sv
