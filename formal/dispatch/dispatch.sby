# ============================================================================
# dispatch.sby
# Dispatcher scoreboard never issues two messages on one instrument
# ============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL --top crl_formal_dispatch crl_pkg.sv crl_ram_1r1w.sv crl_dispatch.sv crl_formal_dispatch.sv
prep -top crl_formal_dispatch

[files]
../../rtl/crl_pkg.sv
../../rtl/common/crl_ram_1r1w.sv
../../rtl/dispatch/crl_dispatch.sv
crl_formal_dispatch.sv
../release_order/crl_formal_reset.svh
