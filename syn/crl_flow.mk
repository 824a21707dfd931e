# ============================================================================
# crl_flow.mk
# Settings shared by the synthesis and layout configs
# ============================================================================

CRL_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export PLATFORM = asap7

# ----------------------------------------------------------------------------
# Sources
# ----------------------------------------------------------------------------

# Expands a file list, following nested -f entries, into absolute paths
crl_expand = $(if $(1),$(if $(filter -f,$(firstword $(1))),$(call crl_expand,$(shell cat $(CRL_ROOT)/$(word 2,$(1)))) $(call crl_expand,$(wordlist 3,$(words $(1)),$(1))),$(CRL_ROOT)/$(firstword $(1)) $(call crl_expand,$(wordlist 2,$(words $(1)),$(1)))))

export VERILOG_FILES      = $(call crl_expand,-f rtl/crl_$(CRL_BUILD).f)
export SDC_FILE           = $(CRL_ROOT)/syn/crl_constraints.sdc
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE     :=

# ----------------------------------------------------------------------------
# Macros
# ----------------------------------------------------------------------------

CRL_MACROS = fakeram7_2048x39 fakeram7_256x256 fakeram7_256x32 fakeram7_128x64 \
             fakeram7_64x256 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46

export ADDITIONAL_LEFS  = $(foreach macro,$(CRL_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS  = $(foreach macro,$(CRL_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY  = fake.*
export MACRO_PLACE_HALO = 2 2

# ----------------------------------------------------------------------------
# Corners
# ----------------------------------------------------------------------------

export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
