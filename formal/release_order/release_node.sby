# ============================================================================
# release_node.sby
# Merge node keeps the slot contract
# ============================================================================

[tasks]
prove
cover

# The invariants of the wrapper make the contract inductive at length 2
[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 12

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL --top crl_formal_release_node crl_pkg.sv crl_sequencer_node.sv crl_formal_release_node.sv
prep -flatten -top crl_formal_release_node
opt -fast
opt_clean

[files]
../../rtl/crl_pkg.sv
../../rtl/sequencer/crl_sequencer_node.sv
crl_formal_release_node.sv
crl_formal_reset.svh
crl_formal_stamp_keys.svh
