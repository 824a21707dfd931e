# ============================================================================
# free_list.sby
# Free list never holds a slot twice
# ============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL --top crl_formal_free_list crl_pkg.sv crl_ram_1r1w.sv crl_fifo.sv crl_order_pool_free.sv crl_formal_free_list.sv
prep -flatten -top crl_formal_free_list
memory_map
opt -fast
opt_clean

[files]
../../rtl/crl_pkg.sv
../../rtl/common/crl_ram_1r1w.sv
../../rtl/common/crl_fifo.sv
../../rtl/order_pool/crl_order_pool_free.sv
crl_formal_free_list.sv
../release_order/crl_formal_reset.svh
