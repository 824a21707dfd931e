# ============================================================================
# release_links_node.sby
# Merge node moves the port field with the stamp and rank
# ============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 6

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL --top crl_formal_release_links_node crl_pkg.sv crl_sequencer_node.sv crl_formal_release_links_node.sv
prep -flatten -top crl_formal_release_links_node
opt -fast
opt_clean

[files]
../../rtl/crl_pkg.sv
../../rtl/sequencer/crl_sequencer_node.sv
crl_formal_release_links_node.sv
../release_order/crl_formal_rank_table.svh
../release_order/crl_formal_reset.svh
