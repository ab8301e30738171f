# =============================================================================
# config.mk : OpenROAD flow configuration, ASAP7
# =============================================================================
# Used by the stock flow as DESIGN_CONFIG. DESIGN_NAME selects the top level
# or one unit, all laid out from this file and constraint.sdc.

MI_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

# =============================================================================
# Design
# =============================================================================
export PLATFORM        = asap7
export DESIGN_NAME    ?= mi_top
export DESIGN_NICKNAME = $(DESIGN_NAME)

# File lists are expanded here because the slang front end takes plain files
MI_FILE_LIST = $(shell cd $(MI_ROOT) && awk '/^-f /{system("grep -v ^// " $$2); next} \
                 !/^\/\// && NF {print}' rtl/mi_top.f)

export VERILOG_FILES   = $(addprefix $(MI_ROOT)/,$(MI_FILE_LIST))
# Layouts take the reduced configuration. MI_SIZE = full takes the full-size
# build, which is only run through placement.
MI_SIZE ?= reduced
export VERILOG_DEFINES = $(if $(filter full,$(MI_SIZE)),,-D MI_REDUCED) -D MI_ASAP7_MACROS
export SDC_FILE        = $(MI_ROOT)/syn/pnr/constraint.sdc

# A submodule laid out alone takes the parameters of its one instance where
# they differ from its defaults. A block is looked up by its nickname first.
# mi_sal, placed alone at full size, takes its defaults in mi_stage (WORDS
# SAL_WORDS, HALF_W CONT_W and RD_TO_EX 6, which is SAL_RD_TO_EX).
MI_PARAMS_mi_dep_span     = HEAD_W 22
export VERILOG_TOP_PARAMS = $(or $(MI_PARAMS_$(DESIGN_NICKNAME)),$(MI_PARAMS_$(DESIGN_NAME)))

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc

# =============================================================================
# Macros
# =============================================================================
MI_MACROS = fakeram7_256x256 fakeram7_64x256 fakeram7_2048x39 fakeram7_128x64 \
            fakeram7_256x32 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46

MI_MACRO_LIBS  = $(foreach macro,$(MI_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

export ADDITIONAL_LEFS = $(foreach macro,$(MI_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(MI_MACRO_LIBS)

export GDS_ALLOW_EMPTY  = fake.*
export MACRO_PLACE_HALO = 2 2
export ADDER_MAP_FILE  :=

# =============================================================================
# Corners
# =============================================================================
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# =============================================================================
# Floorplan and placement
# =============================================================================
# A design whose ports outnumber the pin positions on the edge of a 40% die
# gets a larger die (mi_rx: 5,928 pins need a 569 um perimeter, the block
# mi_act_op 4,332 pins and 416 um, and mi_rpt_build 4,083 pins)
MI_UTILIZATION_mi_rx        = 20
MI_UTILIZATION_mi_act_op    = 15
MI_UTILIZATION_mi_rpt_build = 25

# The full-size mi_fw holds 640 fakeregfile_128x64 tiles (8.36 x 33.6 um,
# 179,776 um2 of the 198,192 um2 placed), which the automatic macro placer did not
# place in over an hour. macro_grid.tcl places them instead, in two banks of
# 20 columns by 16 rows at the left and right core edges (303.3 x 600.6 um
# each, with 2 um halos and 10 um pin channels). Twenty columns make a bank
# half as wide as it is tall, which gives the shortest path from its far
# corner to the record logic between the banks. The core leaves 61 um for
# that logic, so it is set here (49% utilization) rather than from a
# utilization.
MI_LAYOUT = $(DESIGN_NAME)$(if $(filter full,$(MI_SIZE)),_full)

MI_MACRO_COLUMNS_mi_fw_full = 40
MI_DIE_AREA_mi_fw_full      = 0 0 672 608
MI_CORE_AREA_mi_fw_full     = 2 2 670 606

# The full-size mi_sal holds 256 fakeregfile_128x64 tiles (71,910 um2) in two
# banks of 16 columns by 8 rows (241.8 x 298.2 um each). Sixteen columns put
# the 16 tiles of one input-stage group (eight RAM rows of two tiles) in one
# grid row and give each bank 128 tiles. Twelve columns would come nearest
# to a bank half as wide as tall, but they split the tiles 132 and 124 and
# spread groups over two grid rows, for a far corner only 5 um nearer the
# logic (386 against 391 um). The logic takes the 40 um between the banks.
MI_MACRO_COLUMNS_mi_sal_full = 32
MI_DIE_AREA_mi_sal_full      = 0 0 528 306
MI_CORE_AREA_mi_sal_full     = 2 2 526 304

export MI_MACRO_COLUMNS    = $(MI_MACRO_COLUMNS_$(MI_LAYOUT))
export MI_MACRO_CHANNEL    = 10
export MACRO_PLACEMENT_TCL = $(if $(MI_MACRO_COLUMNS),$(MI_ROOT)/syn/pnr/macro_grid.tcl)
export DIE_AREA            = $(MI_DIE_AREA_$(MI_LAYOUT))
export CORE_AREA           = $(MI_CORE_AREA_$(MI_LAYOUT))

export CORE_UTILIZATION ?= $(if $(CORE_AREA),,$(or $(MI_UTILIZATION_$(DESIGN_NAME)),40))

# A full-size design is placed only to time it, so its global placement is
# timing driven but not routability driven. With both, mi_fw took 48.5
# minutes, most of them in 32 routability iterations that did not reach their
# target.
ifeq ($(MI_SIZE),full)
export GPL_ROUTABILITY_DRIVEN = 0
endif
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY    ?= 0.55

export NUM_CORES ?= 3

# Clock tree synthesis repairs hold to zero margin, which routed parasitics
# can turn negative, so hold is repaired to this margin (ps)
export HOLD_SLACK_MARGIN ?= 20

# Per-corner slack, cells, area and route status for check_pnr.py
export POST_FINAL_REPORT_TCL = $(MI_ROOT)/syn/pnr/final_report.tcl

# =============================================================================
# Hierarchical layouts
# =============================================================================
# With MI_HIER set, a unit of this list is laid out around the blocks named
# here, in the flow's hierarchical mode. The flow lays out each block first
# from block.mk beside this file, as DESIGN_NAME <block> and DESIGN_NICKNAME
# <unit>_<block>, and places its abstract as a macro. A block is a module
# name, and one layout serves every instance of it in the unit.
MI_BLOCKS_mi_stage = mi_em mi_tcm mi_act_op
MI_BLOCKS_mi_rpt   = mi_rpt_build mi_fifo_dw

# The report entry of 1,513 bits is held in slices of 505, 505 and 503 bits.
# The slice is laid out at 505 bits and placed three times, and the last
# slice leaves two bits of its macro unused.
MI_PARAMS_mi_rpt_mi_fifo_dw = DEPTH 4 WIDTH 505

export BLOCKS = $(if $(MI_HIER),$(MI_BLOCKS_$(DESIGN_NAME)))

ifneq ($(BLOCKS),)
MI_BLOCK_STEM = $(WORK_HOME)/results/$(PLATFORM)/$(DESIGN_NICKNAME)_$(1)/$(FLOW_VARIANT)/$(1)

# The flow adds a <block>_typ.lib of each block to ADDITIONAL_LIBS, but a
# block laid out at two corners writes <block>_WC.lib and <block>_BC.lib,
# which go to their corners here. The synthesis of the unit takes the block
# ports from the WC file (blocks.tcl).
override ADDITIONAL_LIBS = $(MI_MACRO_LIBS)
export WC_LIB_FILES     += $(foreach block,$(BLOCKS),$(call MI_BLOCK_STEM,$(block))_WC.lib)
export BC_LIB_FILES     += $(foreach block,$(BLOCKS),$(call MI_BLOCK_STEM,$(block))_BC.lib)

# The platform's grid for designs with blocks joins macros from M5 to M6
# only, so unit_pdn.tcl also joins the M4 supply pins of the RAM macros left
# in the unit. The floorplan stops if a macro or tap cell is off the grid.
export PDN_TCL      = $(MI_ROOT)/syn/pnr/unit_pdn.tcl
export POST_PDN_TCL = $(MI_ROOT)/syn/pnr/power_check.tcl

export MI_BLOCKS              = $(BLOCKS)
export MI_BLOCK_LIBS          = $(foreach block,$(BLOCKS),$(call MI_BLOCK_STEM,$(block))_WC.lib)
export SYNTH_CANONICALIZE_TCL = $(MI_ROOT)/syn/pnr/blocks.tcl
endif
