# ============================================================================
# m009.eqy
# Equivalence of mutant m009 in the auction clamp
# ============================================================================

# The clamp returns low both when the reference is below low and when it
# equals low, unless the range is empty (low above high). Only a gap
# candidate can be empty, and then its present bit is low and its stage-1
# point and distance are never read. Those nets are left unmatched, so the
# proof runs through the stage-1 registers.

[gold]
read_slang -D SYNTHESIS --top crl_auction {gold}/rtl/crl_pkg.sv {gold}/rtl/auction/crl_auction.sv
prep -top crl_auction
memory_map
opt_clean

[gate]
read_slang -D SYNTHESIS --top crl_auction {gate}/rtl/crl_pkg.sv {gate}/rtl/auction/crl_auction.sv
prep -top crl_auction
memory_map
opt_clean

[match *]
gold-nomatch point*
gold-nomatch s1_point_q*
gold-nomatch s1_distance_q*
gate-nomatch point*
gate-nomatch s1_point_q*
gate-nomatch s1_distance_q*

[strategy sat]
use sat
depth 5

[strategy sby]
use sby
depth 4
engine smtbmc bitwuzla
