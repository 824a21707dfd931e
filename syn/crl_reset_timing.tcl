# ============================================================================
# crl_reset_timing.tcl
# Reset recovery and removal timing after placement
# ============================================================================

# Sourced by make pnr before clock tree synthesis, when placement has
# buffered rst_ni. The input delays of rst_ni are already set by the
# constraints, so lifting the exception times recovery and removal against
# them. The clock tree step writes the constraints it ends with, so every
# later stage keeps the change.
set sta_recovery_removal_checks_enabled 1
unset_path_exceptions -from [get_ports rst_ni]
