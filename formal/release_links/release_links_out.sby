# ============================================================================
# release_links_out.sby
# Root pops reach the release register in order
# ============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 12

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL --top crl_formal_release_links_out crl_pkg.sv crl_fifo.sv crl_ram_1r1w.sv crl_sequencer_port.sv crl_sequencer_node.sv crl_sequencer.sv crl_formal_release_links_out.sv
prep -flatten -top crl_formal_release_links_out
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
crl_formal_release_links_out.sv
../release_order/crl_formal_sequencer_env.svh
../release_order/crl_formal_reset.svh
