# ============================================================================
# crl_pnr.mk
# Small corner build for place and route
# ============================================================================

CRL_BUILD = small

include $(dir $(lastword $(MAKEFILE_LIST)))crl_flow.mk

export DESIGN_NAME       = crl_small
export DESIGN_NICKNAME   = crl_small
export CORE_UTILIZATION  = 30
export PLACE_DENSITY     = 0.55

# Reset recovery and removal are timed from clock tree synthesis on
export PRE_CTS_TCL       = $(CRL_ROOT)/syn/crl_reset_timing.tcl
