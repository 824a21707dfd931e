# ============================================================================
# m009.eqy
# Equivalence of mutant m009 in the auction clamp
# ============================================================================

# The clamp returns low both when the reference is below low and when it
# equals low, so the swapped compare cannot change any output.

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

[strategy sat]
use sat
depth 5
