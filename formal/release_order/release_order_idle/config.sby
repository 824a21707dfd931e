# ============================================================================
# release_order.sby
# Sequencer releases in timestamp order
# ============================================================================

[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL -D IDLE_BOUND --top crl_formal_release_order crl_pkg.sv crl_fifo.sv crl_ram_1r1w.sv crl_sequencer_port.sv crl_sequencer_node.sv crl_sequencer.sv crl_formal_release_order.sv
prep -flatten -top crl_formal_release_order
memory_map
opt -fast
opt_clean

[files]
../../rtl/crl_pkg.sv
../../rtl/common/crl_fifo.sv
../../rtl/common/crl_ram_1r1w.sv
../../rtl/sequencer/crl_sequencer_port.sv
../../rtl/sequencer/crl_sequencer_node.sv
../../rtl/sequencer/crl_sequencer.sv
crl_formal_release_order.sv
