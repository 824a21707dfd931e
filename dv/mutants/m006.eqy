# ============================================================================
# m006.eqy
# Equivalence of the merge node's rank reset fault
# ============================================================================

# scripts/mutants replaces {gold} and {gate} with the unchanged and the
# mutated copy of the tree. The node is read alone.

[gold]
read_slang -D SYNTHESIS {gold}/rtl/crl_pkg.sv {gold}/rtl/sequencer/crl_sequencer_node.sv --top crl_sequencer_node
prep -flatten -top crl_sequencer_node
async2sync

[gate]
read_slang -D SYNTHESIS {gate}/rtl/crl_pkg.sv {gate}/rtl/sequencer/crl_sequencer_node.sv --top crl_sequencer_node
prep -flatten -top crl_sequencer_node
async2sync

# The rank compare and the snapshot valid bits stay in one partition, so the
# proof sees that the reset value of key_rank_lt_q is read only while
# snap_valid_q is clear. Both registers load in every cycle.
[match *]
nodefault
gold-nomatch key_rank_lt_q
gold-nomatch snap_valid_q
gold-match /[a-z_]+_[io]/
gold-match *_q

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
