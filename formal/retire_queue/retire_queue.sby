# ============================================================================
# retire_queue.sby
# Ingress retire queue never overflows
# ============================================================================

# prove runs at the proof size of the other folders, min2, default and large
# at the in-flight limits of those builds. Small limits need no span bounds
# and are proved by a longer induction instead.
[tasks]
prove
min2
default
large
cover

[options]
prove: mode prove
prove: depth 2
min2: mode prove
min2: depth 12
default: mode prove
default: depth 2
large: mode prove
large: depth 2
cover: mode cover
cover: depth 40

[engines]
smtbmc yices

[script]
prove: read_slang -D SYNTHESIS -D FORMAL -G MaxInFlight=4 --top crl_formal_retire_queue crl_pkg.sv crl_ingress_pkg.sv crl_fifo.sv crl_ram_1rw.sv crl_ram_1r1w.sv crl_fakeram_blackbox.sv crl_rr_arb.sv crl_ingress_frame.sv crl_ingress_session.sv crl_ingress.sv crl_formal_retire_queue.sv
min2: read_slang -D SYNTHESIS -D FORMAL -G MaxInFlight=2 -G Spans=0 --top crl_formal_retire_queue crl_pkg.sv crl_ingress_pkg.sv crl_fifo.sv crl_ram_1rw.sv crl_ram_1r1w.sv crl_fakeram_blackbox.sv crl_rr_arb.sv crl_ingress_frame.sv crl_ingress_session.sv crl_ingress.sv crl_formal_retire_queue.sv
default: read_slang -D SYNTHESIS -D FORMAL -G MaxInFlight=16 -G Bound=12 --top crl_formal_retire_queue crl_pkg.sv crl_ingress_pkg.sv crl_fifo.sv crl_ram_1rw.sv crl_ram_1r1w.sv crl_fakeram_blackbox.sv crl_rr_arb.sv crl_ingress_frame.sv crl_ingress_session.sv crl_ingress.sv crl_formal_retire_queue.sv
large: read_slang -D SYNTHESIS -D FORMAL -G MaxInFlight=32 -G Bound=28 --top crl_formal_retire_queue crl_pkg.sv crl_ingress_pkg.sv crl_fifo.sv crl_ram_1rw.sv crl_ram_1r1w.sv crl_fakeram_blackbox.sv crl_rr_arb.sv crl_ingress_frame.sv crl_ingress_session.sv crl_ingress.sv crl_formal_retire_queue.sv
cover: read_slang -D SYNTHESIS -D FORMAL -G MaxInFlight=4 --top crl_formal_retire_queue crl_pkg.sv crl_ingress_pkg.sv crl_fifo.sv crl_ram_1rw.sv crl_ram_1r1w.sv crl_fakeram_blackbox.sv crl_rr_arb.sv crl_ingress_frame.sv crl_ingress_session.sv crl_ingress.sv crl_formal_retire_queue.sv
prep -flatten -top crl_formal_retire_queue
memory_map
opt -fast
opt_clean

[files]
../../rtl/crl_pkg.sv
../../rtl/ingress/crl_ingress_pkg.sv
../../rtl/common/crl_fifo.sv
../../rtl/common/crl_ram_1rw.sv
../../rtl/common/crl_ram_1r1w.sv
../../rtl/common/crl_rr_arb.sv
../../syn/crl_fakeram_blackbox.sv
../../rtl/ingress/crl_ingress_frame.sv
../../rtl/ingress/crl_ingress_session.sv
../../rtl/ingress/crl_ingress.sv
crl_formal_retire_queue.sv
../release_order/crl_formal_reset.svh
