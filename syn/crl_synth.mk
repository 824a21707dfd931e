# ============================================================================
# crl_synth.mk
# Full-size default build for synthesis and timing
# ============================================================================

CRL_BUILD = default

include $(dir $(lastword $(MAKEFILE_LIST)))crl_flow.mk

export DESIGN_NAME       = crl_default
export DESIGN_NICKNAME   = crl_default
export CORE_UTILIZATION  = 30
export PLACE_DENSITY     = 0.55
export NUM_CORES         ?= 4
