# ============================================================================
# scoreboard.sby
# One message in flight per instrument
# ============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL --top crl_formal_scoreboard crl_pkg.sv crl_ram_1r1w.sv crl_dispatch.sv crl_formal_scoreboard.sv
prep -flatten -top crl_formal_scoreboard
memory_map
opt -fast
opt_clean

[files]
../../rtl/crl_pkg.sv
../../rtl/common/crl_ram_1r1w.sv
../../rtl/dispatch/crl_dispatch.sv
crl_formal_scoreboard.sv
../release_order/crl_formal_reset.svh
