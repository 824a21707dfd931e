# ============================================================================
# crl_pnr.mk
# Reduced-size build for place and route
# ============================================================================

CRL_BUILD = small

include $(dir $(lastword $(MAKEFILE_LIST)))crl_flow.mk

export DESIGN_NAME          = crl_$(CRL_BUILD)
export DESIGN_NICKNAME      = crl_$(CRL_BUILD)
export CORE_UTILIZATION     = 30
export PLACE_DENSITY        = 0.55
export NUM_CORES           ?= 2

# Reset recovery and removal are timed from clock tree synthesis on
export PRE_CTS_TCL          = $(CRL_ROOT)/syn/crl_reset_timing.tcl

# Slack per corner, reset checks and unrouted nets for syn/run
export POST_FINAL_REPORT_TCL = $(CRL_ROOT)/syn/crl_signoff_report.tcl
