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

# COU_PKG replaces rtl/cou_pkg.sv for a unit laid out at reduced size
COU_PKG ?= $(COU_ROOT)/rtl/cou_pkg.sv
export VERILOG_FILES    = $(patsubst $(COU_ROOT)/rtl/cou_pkg.sv,$(COU_PKG),\
                            $(addprefix $(COU_ROOT)/,$(shell grep '\.sv$$' $(COU_ROOT)/rtl/cou_hbmc.f)))
export SDC_FILE         = $(COU_SYN_DIR)/constraint.sdc

# The RAM wrapper tiles arrays of 4,096 bits and more onto the register-file
# macros only when COU_RAM_MACROS is defined.
export SYNTH_HDL_FRONTEND = slang
export VERILOG_DEFINES    = -D COU_RAM_MACROS

# -----------------------------------------------------------------------------
# Units of make pnr
# -----------------------------------------------------------------------------
# Every module instance of cou_hbmc lies in one of these units, except the
# glue of cou_hbmc and cou_hbmc_pc, which is laid out only with the block.
# cou_qos is laid out whole, with its two arbiters and its deficit counters.
# cou_maint, laid out at reduced size, covers its own glue and the paths
# between the maintenance units, which are also laid out alone. Units start
# in this order.
COU_UNITS = cou_axi_port cou_addr_map cou_phy_if cou_cmd_arb cou_refresh \
            cou_apb_cdc cou_maint_port cou_drift cou_row_gen cou_regs \
            cou_train cou_wbuf cou_timing cou_rdpath cou_train_store \
            cou_maint cou_qos cou_col_sched

# Units of about 20,000 cells and more, which pnr.sh lays out one at a time
COU_LARGE_UNITS = cou_axi_port cou_train cou_wbuf cou_timing cou_rdpath \
                  cou_train_store cou_maint cou_qos cou_col_sched

# Units past 40,000 cells are laid out at reduced sizes. pnr.sh writes these
# cou_pkg.sv parameters into a copy of the package for that unit alone. The
# AXI port also takes half the data width, because its data path holds most
# of its cells, and keeps its return-buffer macros at half the width.
COU_REDUCE_cou_col_sched   = RD_ENTRIES=16 RD_ENTRY_W=4 WR_ENTRIES=8 WR_ENTRY_W=3
COU_REDUCE_cou_axi_port    = AXI_DATA_W=256 AXI_ID_W=3 MAX_BURSTS=4 BURST_W=2
COU_REDUCE_cou_train_store = NUM_LANES=4
COU_REDUCE_cou_maint       = NUM_LANES=2
export COU_REDUCE = $(COU_REDUCE_$(DESIGN_NAME))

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
# A unit with many ports for its area takes a lower utilization, so that
# its die has room for every pin at the pin placer's spacing.
COU_UTILIZATION_cou_phy_if = 25

export CORE_UTILIZATION ?= $(or $(COU_UTILIZATION_$(DESIGN_NAME)),40)
export PLACE_DENSITY    ?= 0.60

# A unit named here lets the flow's timing repair add up to this many
# buffers per hundred instances instead of 20, because many of its
# registered ports take a hold buffer.
COU_MAX_BUFFER_PERCENT_cou_phy_if = 100

ifneq ($(COU_MAX_BUFFER_PERCENT_$(DESIGN_NAME)),)
export COU_MAX_BUFFER_PERCENT = $(COU_MAX_BUFFER_PERCENT_$(DESIGN_NAME))
export PRE_CTS_TCL            = $(COU_SYN_DIR)/hold_repair.tcl
export PRE_GLOBAL_ROUTE_TCL   = $(COU_SYN_DIR)/hold_repair.tcl
endif
