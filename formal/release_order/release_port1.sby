# ============================================================================
# release_port1.sby
# Port 1 queue keeps the slot contract
# ============================================================================

[tasks]
prove
cover

# The invariants of the wrapper make the contract inductive at length 2
[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 12

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL -G Port=1 --top crl_formal_release_port crl_pkg.sv crl_fifo.sv crl_ram_1r1w.sv crl_sequencer_port.sv crl_formal_release_port.sv
prep -flatten -top crl_formal_release_port
memory_map
opt -fast
opt_clean

[files]
../../rtl/crl_pkg.sv
../../rtl/common/crl_fifo.sv
../../rtl/common/crl_ram_1r1w.sv
../../rtl/sequencer/crl_sequencer_port.sv
crl_formal_release_port.sv
crl_formal_reset.svh
crl_formal_stamp_keys.svh
