# ============================================================================
# crl_pnr.mk
# Reduced-size build for place and route
# ============================================================================

# The minimum-range build, the smallest of the tested ranges, has 421,548
# standard cells after synthesis (syn/run synth min), so it is laid out one
# unit at a time. Its largest units are the matching core (96,261 cells),
# the journal (64,626) and risk (63,101). The engine glue between the units
# (78 cells) is not laid out.
CRL_BUILD  = min
CRL_CONFIG = CfgMin
CRL_UNITS  = ingress sequencer risk instrument dispatch match order_pool ladder auction journal report control

include $(dir $(lastword $(MAKEFILE_LIST)))crl_flow.mk

# syn/run sets CRL_UNIT to lay out one unit of the build alone
CRL_UNIT ?=
ifeq ($(CRL_UNIT),)
export DESIGN_NAME          = crl_$(CRL_BUILD)
else
export DESIGN_NAME          = crl_$(CRL_UNIT)
export VERILOG_TOP_PARAMS   = Cfg crl_pkg::$(CRL_CONFIG)
endif

export DESIGN_NICKNAME      = $(DESIGN_NAME)
export CORE_UTILIZATION     = 30
export PLACE_DENSITY        = 0.55
export NUM_CORES           ?= 2

# Hold repair aims 40 ps above zero. It works on placement and global-route
# parasitics, and the report unit still ended up to 22 ps short at its
# regfile write-data pins after detailed routing. Hold repair inserts no
# buffer that would make setup fail, so in the other units the margin only
# adds delay buffers on paths that are already short. The auction unit has
# no macro, and nearly every register of its scan pipeline is loaded from a
# register or an input with less than 40 ps of hold slack, so at 40 ps the
# resizer stops at its buffer limit of a fifth of the cells. It aims 20 ps
# above zero.
ifeq ($(CRL_UNIT),auction)
export HOLD_SLACK_MARGIN    = 20
else
export HOLD_SLACK_MARGIN    = 40
endif

# Reset recovery and removal are timed from clock tree synthesis on
export PRE_CTS_TCL          = $(CRL_ROOT)/syn/crl_reset_timing.tcl

# Slack per corner, reset checks and unrouted nets for syn/run
export POST_FINAL_REPORT_TCL = $(CRL_ROOT)/syn/crl_signoff_report.tcl
