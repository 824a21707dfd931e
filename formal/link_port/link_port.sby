# ============================================================================
# link_port.sby
# Order pool next-link port returns and holds its read
# ============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL --top crl_formal_link_port crl_pkg.sv crl_ram_1rw.sv crl_ram_1r1w.sv crl_fifo.sv crl_order_pool_free.sv crl_order_pool_session.sv crl_order_pool.sv crl_formal_link_port.sv
prep -flatten -top crl_formal_link_port
memory_map
opt -fast
opt_clean

[files]
../../rtl/crl_pkg.sv
../../rtl/common/crl_ram_1rw.sv
../../rtl/common/crl_ram_1r1w.sv
../../rtl/common/crl_fifo.sv
../../rtl/order_pool/crl_order_pool_free.sv
../../rtl/order_pool/crl_order_pool_session.sv
../../rtl/order_pool/crl_order_pool.sv
crl_formal_link_port.sv
../release_order/crl_formal_reset.svh
