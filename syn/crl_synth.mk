# ============================================================================
# crl_synth.mk
# Full-size build for synthesis and timing
# ============================================================================

CRL_BUILD ?= default

include $(dir $(lastword $(MAKEFILE_LIST)))crl_flow.mk

export DESIGN_NAME            = crl_$(CRL_BUILD)
export DESIGN_NICKNAME        = crl_$(CRL_BUILD)
export SYNTH_CANONICALIZE_TCL = $(CRL_ROOT)/syn/crl_keep_units.tcl
export NUM_CORES              ?= 4
