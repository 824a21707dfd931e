# ============================================================================
# crl_unit.mk
# One unit synthesized alone for timing
# ============================================================================

# syn/run sets CRL_UNIT, CRL_BUILD and CRL_KEEP
CRL_UNIT  ?=
CRL_BUILD ?= default
CRL_KEEP  ?= flat

ifeq ($(CRL_UNIT),)
$(error CRL_UNIT names no unit)
endif

include $(dir $(lastword $(MAKEFILE_LIST)))crl_flow.mk

# The configuration is the one the build's top level passes down
CRL_CONFIG := $(shell sed -n 's/^ *parameter crl_cfg_t Cfg = \(Cfg[A-Za-z0-9]*\).*/\1/p' \
                $(CRL_ROOT)/rtl/builds/crl_$(CRL_BUILD).sv)
ifeq ($(CRL_CONFIG),)
$(error rtl/builds/crl_$(CRL_BUILD).sv names no configuration)
endif

export DESIGN_NAME        = crl_$(CRL_UNIT)
export DESIGN_NICKNAME    = crl_$(CRL_UNIT)
export VERILOG_TOP_PARAMS = Cfg crl_pkg::$(CRL_CONFIG)
export NUM_CORES         ?= 2

# The submodules variant keeps every module below the unit, so that the
# worst paths cross named ports. It maps differently from make synth.
ifeq ($(CRL_KEEP),submodules)
export SYNTH_CANONICALIZE_TCL = $(CRL_ROOT)/syn/crl_keep_submodules.tcl
else ifneq ($(CRL_KEEP),flat)
$(error CRL_KEEP is flat or submodules, not $(CRL_KEEP))
endif
