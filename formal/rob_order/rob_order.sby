# ============================================================================
# rob_order.sby
# Reorder buffer loses and duplicates nothing
# ============================================================================

[tasks]
prove
cover

# The invariants of the wrapper make the properties inductive at length 2
[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 12

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL --top crl_formal_rob_order crl_pkg.sv crl_fifo.sv crl_journal_rob.sv crl_formal_rob_order.sv
prep -flatten -top crl_formal_rob_order
memory_map
opt -fast
opt_clean

[files]
../../rtl/crl_pkg.sv
../../rtl/common/crl_fifo.sv
../../rtl/journal/crl_journal_rob.sv
crl_formal_rob_order.sv
../release_order/crl_formal_reset.svh
