# running in release_order_idle/src/
read_slang -D SYNTHESIS -D FORMAL -D IDLE_BOUND --top crl_formal_release_order crl_pkg.sv crl_fifo.sv crl_ram_1r1w.sv crl_sequencer_port.sv crl_sequencer_node.sv crl_sequencer.sv crl_formal_release_order.sv
prep -flatten -top crl_formal_release_order
memory_map
opt -fast
opt_clean

hierarchy -smtcheck
rename -witness
write_jny -no-connections ../model/design.json
write_rtlil ../model/design.il
