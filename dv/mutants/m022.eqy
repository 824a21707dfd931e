# ============================================================================
# m022.eqy
# Equivalence of the always-on link read fault
# ============================================================================

# scripts/mutants replaces {gold} and {gate} with the unchanged and the
# mutated copy of the tree. The pool is read inside crl_m022_client, which
# drives the link port as the matching core does.

[gold]
read_slang -D SYNTHESIS {gold}/rtl/crl_pkg.sv {gold}/rtl/common/crl_ram_1rw.sv {gold}/rtl/common/crl_ram_1r1w.sv {gold}/rtl/common/crl_fifo.sv {gold}/rtl/order_pool/crl_order_pool_free.sv {gold}/rtl/order_pool/crl_order_pool_session.sv {gold}/rtl/order_pool/crl_order_pool.sv {gold}/dv/mutants/crl_m022_client.sv --top crl_m022_client
prep -flatten -top crl_m022_client
memory_map c:u_pool.u_next_ram.gen_array.memory_q
async2sync

[gate]
read_slang -D SYNTHESIS {gate}/rtl/crl_pkg.sv {gate}/rtl/common/crl_ram_1rw.sv {gate}/rtl/common/crl_ram_1r1w.sv {gate}/rtl/common/crl_fifo.sv {gate}/rtl/order_pool/crl_order_pool_free.sv {gate}/rtl/order_pool/crl_order_pool_session.sv {gate}/rtl/order_pool/crl_order_pool.sv {gate}/dv/mutants/crl_m022_client.sv --top crl_m022_client
prep -flatten -top crl_m022_client
memory_map c:u_pool.u_next_ram.gen_array.memory_q
async2sync

# The read registers of the next-link RAM load on every idle cycle in the
# mutant, so they and the read delay of the harness are proved sequentially.
# The link array is mapped to flops and matched word by word, because both
# designs write it alike. Left as a memory it would fall inside the read
# partition, which the sby strategy cannot read.
[match *]
nodefault
gold-nomatch *u_pool.u_next_ram.gen_array.array_rdata_q
gold-nomatch *u_pool.u_next_ram.gen_array.gen_latency_2.*
gold-nomatch read_delay_q
gold-match /[a-z_]+_[io]/
gold-match *.init_done_o
gold-match *.count_o
gold-match *_q
gold-match u_pool.u_next_ram.gen_array.memory_q*

# The read data reaches the port two cycles after its request, so induction
# at depth 4 covers it
[strategy sat]
use sat
depth 4

[strategy sby]
use sby
depth 4
engine smtbmc bitwuzla
