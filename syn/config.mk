# =============================================================================
# config.mk : OpenROAD flow settings for Courante-HBMC on ASAP7
# =============================================================================

COU_SYN_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
COU_ROOT    := $(patsubst %/,%,$(dir $(COU_SYN_DIR)))

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------
export PLATFORM         = asap7
export DESIGN_NAME     ?= cou_hbmc
export DESIGN_NICKNAME  = courante
export FLOW_VARIANT    ?= $(DESIGN_NAME)

export VERILOG_FILES    = $(addprefix $(COU_ROOT)/,$(shell grep '\.sv$$' $(COU_ROOT)/rtl/cou_hbmc.f))
export SDC_FILE         = $(COU_SYN_DIR)/constraint.sdc

# The RAM wrapper tiles arrays of 4,096 bits and more onto the register-file
# macros only when COU_RAM_MACROS is defined.
export SYNTH_HDL_FRONTEND = slang
export VERILOG_DEFINES    = -D COU_RAM_MACROS

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------
export SYNTH_ARGS             = -noabc
export ADDER_MAP_FILE        :=
export ABC_CLOCK_PERIOD_IN_PS = 1876

# The column scheduler and the full design keep their module hierarchy
# through ABC, because ABC on the flat column scheduler ran for over an hour
# on two cores. Paths that cross a module boundary are then optimized less.
ifneq ($(filter cou_col_sched cou_hbmc,$(FLOW_VARIANT)),)
export SYNTH_HIERARCHICAL = 1
endif

# -----------------------------------------------------------------------------
# Corners
# -----------------------------------------------------------------------------
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# -----------------------------------------------------------------------------
# RAM macros
# -----------------------------------------------------------------------------
COU_MACROS = fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46

export ADDITIONAL_LEFS  = $(foreach m,$(COU_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS  = $(foreach m,$(COU_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY  = fake.*
export MACRO_PLACE_HALO = 2 2

# -----------------------------------------------------------------------------
# Layout
# -----------------------------------------------------------------------------
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY    ?= 0.60
