# ============================================================================
# crl_keep_submodules.tcl
# Every module below a unit kept through synthesis
# ============================================================================

# Sourced by the flow after the design is read. Liberty cells are
# blackboxes and are left out of the selection.
hierarchy -top $::env(DESIGN_NAME)
setattr -mod -set keep_hierarchy 1 * $::env(DESIGN_NAME) %d
select -clear
