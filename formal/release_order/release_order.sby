# ============================================================================
# release_order.sby
# Sequencer releases in timestamp order
# ============================================================================

[tasks]
bmc
cover
idle

[options]
bmc: mode bmc
bmc: depth 16
cover: mode cover
cover: depth 16
idle: mode prove
idle: depth 2

[engines]
bmc: smtbmc bitwuzla
cover: smtbmc yices
idle: smtbmc yices

[script]
~idle: read_slang -D SYNTHESIS -D FORMAL --top crl_formal_release_order crl_pkg.sv crl_fifo.sv crl_ram_1r1w.sv crl_sequencer_port.sv crl_sequencer_node.sv crl_sequencer.sv crl_formal_release_order.sv
idle: read_slang -D SYNTHESIS -D FORMAL -D IDLE_BOUND --top crl_formal_release_order crl_pkg.sv crl_fifo.sv crl_ram_1r1w.sv crl_sequencer_port.sv crl_sequencer_node.sv crl_sequencer.sv crl_formal_release_order.sv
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
crl_formal_sequencer_env.svh
crl_formal_rank_table.svh
crl_formal_reset.svh
crl_formal_stamp_keys.svh
