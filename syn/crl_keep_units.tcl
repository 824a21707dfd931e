# ============================================================================
# crl_keep_units.tcl
# Engine units kept as modules through synthesis
# ============================================================================

# Sourced by the flow after the design is read. Everything else is still
# flattened, so every cell of the netlist carries the name of its unit. ABC
# then does not optimize across the unit ports.
foreach unit {
  u_ingress u_sequencer u_risk u_instrument u_dispatch u_match
  u_order_pool u_ladder u_auction u_journal u_report u_control
} {
  select -assert-mod-count 1 crl_engine*/$unit %M
  setattr -mod -set keep_hierarchy 1 crl_engine*/$unit %M
}
