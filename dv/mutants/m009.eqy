# ============================================================================
# m009.eqy
# Equivalence of the auction clamp fault
# ============================================================================

# scripts/mutants replaces {gold} and {gate} with the unchanged and the
# mutated copy of the tree.

[gold]
read_slang -D SYNTHESIS {gold}/rtl/crl_pkg.sv {gold}/rtl/auction/crl_auction.sv --top crl_auction
prep -top crl_auction
async2sync

[gate]
read_slang -D SYNTHESIS {gate}/rtl/crl_pkg.sv {gate}/rtl/auction/crl_auction.sv --top crl_auction
prep -top crl_auction
async2sync

# The candidate point and distance registers hold different values in the two
# designs whenever a gap candidate is empty, so they and the final pick are
# left unmatched and proved sequentially. Only registers that the fault
# cannot reach are used as cut points.
[match *]
nodefault
gold-match *_i
gold-match *_o
gold-match s1_valid_q
gold-match s2_valid_q
gold-match s1_totals_q
gold-match s1_ctx_q
gold-match s2_ctx_q
gold-match s1_sell*_q
gold-match s1_buy*_q
gold-match s1_best_distance_q
gold-match s2_best_distance_q
gold-match s2_volume_q
gold-match s2_imbalance_q

# The datapath is three stages deep with no feedback, so induction at depth 4
# covers every path from the inputs to the outputs
[strategy sby]
use sby
depth 4
engine smtbmc bitwuzla
