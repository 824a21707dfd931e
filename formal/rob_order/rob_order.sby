# ============================================================================
# rob_order.sby
# Reorder buffer loses and duplicates nothing
# ============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 20

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL --top crl_formal_rob_order crl_pkg.sv crl_fifo.sv crl_journal_rob.sv crl_formal_rob_order.sv
prep -top crl_formal_rob_order

[files]
../../rtl/crl_pkg.sv
../../rtl/common/crl_fifo.sv
../../rtl/journal/crl_journal_rob.sv
crl_formal_rob_order.sv
