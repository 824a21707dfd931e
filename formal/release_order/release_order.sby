# ============================================================================
# release_order.sby
# Sequencer releases in timestamp order
# ============================================================================

[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 24
cover: mode cover
cover: depth 24

[engines]
bmc: smtbmc yices
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL --top crl_formal_release_order crl_pkg.sv crl_fifo.sv crl_ram_1r1w.sv crl_sequencer_port.sv crl_sequencer_node.sv crl_sequencer.sv crl_formal_release_order.sv
prep -top crl_formal_release_order

[files]
../../rtl/crl_pkg.sv
../../rtl/common/crl_fifo.sv
../../rtl/common/crl_ram_1r1w.sv
../../rtl/sequencer/crl_sequencer_port.sv
../../rtl/sequencer/crl_sequencer_node.sv
../../rtl/sequencer/crl_sequencer.sv
crl_formal_release_order.sv
