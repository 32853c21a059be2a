# one design unit of either build, from its gate netlist to GDS on ASAP7
GD_HOME    := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)
GD_UNIT    ?= gd_top
GD_VARIANT ?= obs1
GD_NETLIST ?= $(GD_HOME)/build/pnr/$(GD_VARIANT)/$(GD_UNIT)/synth/$(GD_UNIT).v

# Units laid out before are placed as macros from the abstracts of their own runs. Those of
# GD_SHARED_BLOCKS have the same RTL in both builds and come from the build GD_BASE_VARIANT.
GD_BLOCKS        ?=
GD_SHARED_BLOCKS ?=
GD_BASE_VARIANT  ?= obs1
GD_BLOCK_WORK    ?= $(GD_HOME)/build/pnr
gd_block_variant  = $(if $(filter $(1),$(GD_SHARED_BLOCKS)),$(GD_BASE_VARIANT),$(GD_VARIANT))
gd_block_dir      = $(GD_BLOCK_WORK)/$(call gd_block_variant,$(1))/$(1)/flow/results/asap7/$(1)/$(call gd_block_variant,$(1))

export PLATFORM        = asap7
export DESIGN_NAME     = $(GD_UNIT)
export DESIGN_NICKNAME = $(GD_UNIT)
export FLOW_VARIANT    = $(GD_VARIANT)

export SYNTH_NETLIST_FILES = $(GD_NETLIST)
export SDC_FILE            = $(GD_HOME)/syn/gd_layout.sdc

# macros of the RAM wrappers, the same set as the simulation models
GD_MACROS := $(basename $(notdir $(wildcard $(GD_HOME)/rtl/sim/fake*.v)))
export ADDITIONAL_LEFS = $(foreach m,$(GD_MACROS),$(FLOW_HOME)/platforms/asap7/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(GD_MACROS),$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*

# slow corner for the single-corner steps, both corners for timing and repair
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# A part over blocks gets M7 stripes that reach the M6 supply pins of each block, so the
# units that serve as blocks route no higher than M6. With M7 in use inside a block, its
# abstract covers M7 and the grid of the part stops at PDN-0006.
GD_BLOCK_UNITS = gd_regs gd_guard gd_dma gd_obs gd_cap gd_align gd_cfr gd_act gd_bank \
	gd_lutb gd_temp gd_solve_arb gd_solve_basis gd_solve_store gd_solve_prep gd_solve_chol \
	gd_solve_update gd_solve_coef gd_solve_lane
ifneq ($(filter $(GD_UNIT),$(GD_BLOCK_UNITS)),)
export MAX_ROUTING_LAYER = M6
endif

ifneq ($(GD_BLOCKS),)
export ADDITIONAL_LEFS += $(foreach b,$(GD_BLOCKS),$(call gd_block_dir,$(b))/$(b).lef)
export ADDITIONAL_GDS  = $(foreach b,$(GD_BLOCKS),$(call gd_block_dir,$(b))/6_final.gds)
export WC_LIB_FILES   += $(foreach b,$(GD_BLOCKS),$(call gd_block_dir,$(b))/$(b)_WC.lib)
export BC_LIB_FILES   += $(foreach b,$(GD_BLOCKS),$(call gd_block_dir,$(b))/$(b)_BC.lib)
export PDN_TCL         = $(GD_HOME)/syn/gd_blocks_pdn.tcl
export GD_PART_BLOCKS  = gd_solve
export CORE_UTILIZATION = 30
endif

# floorplan
export CORE_UTILIZATION ?= 45
export PLACE_DENSITY    ?= 0.60
export CORE_ASPECT_RATIO ?= 1
export CORE_MARGIN      ?= 2
export MACRO_PLACE_HALO ?= 2 2

# The units with many macros get a lower utilization, so that the channels between the
# macros keep room for the cells that feed them.
ifneq ($(filter $(GD_UNIT),gd_bank gd_lutb gd_cap gd_temp gd_solve_store gd_solve_chol),)
export CORE_UTILIZATION = 30
endif

# gd_solve_chol: the macro placer packs the 64 fakeregfile_64x64 of the factor banks 2 to 3 um
# apart, and at a halo of 2 um global routing left 9,000 tracks over capacity in the channels
# between them, where the read data of the banks meet the row buffer.
ifneq ($(filter $(GD_UNIT),gd_solve_chol),)
export MACRO_PLACE_HALO = 8 8
endif

# gd_bank: one fakeregfile_64x64 per bank, 48 macros, which route clean from 30 to 38 %.
# fakeregfile_128x64 is not used. Its M4 supply straps begin 0.024 um from its pins, in the
# part of the macro that its obstruction leaves open, and the router left violations there at
# every halo and utilization tried (2 and 10 um, 30 and 20 %).
ifneq ($(filter $(GD_UNIT),gd_bank),)
export CORE_UTILIZATION = 35
export MACRO_PLACE_HALO = 2 2
endif

# gd_top: the blocks are placed along the data flow by syn/gd_top_macros.tcl, with channels of
# 20 to 80 um between neighbours, and the die is the size that this plan needs over the
# abstracts, its height that of gd_solve. The two-input build has a second gd_cap and gd_align
# stack beside the first, so its die is wider by that stack and its channel, 397 um. The blocks
# keep a 4 um halo, so that the glue that joins two neighbours is placed between them.
ifneq ($(filter $(GD_UNIT),gd_top),)
export CORE_UTILIZATION =
ifeq ($(GD_VARIANT),obs2)
export DIE_AREA  ?= 0 0 2607 1359
export CORE_AREA ?= 5 5 2602 1354
else
export DIE_AREA  ?= 0 0 2210 1359
export CORE_AREA ?= 5 5 2205 1354
endif
export MACRO_PLACE_HALO     = 4 4
export MACRO_PLACEMENT_TCL  = $(GD_HOME)/syn/gd_top_macros.tcl

# Up to M7, global routing over the blocks of this release ended 20,000 tracks short, most
# across the 40 um channels between gd_cfr and gd_act, which the nets cross east to west while
# the blocks cover M6. M8 adds a horizontal layer over the blocks below the M9 stripes.
export MAX_ROUTING_LAYER    = M8
export PRE_IO_PLACEMENT_TCL = $(GD_HOME)/syn/gd_top_pins.tcl

# The tree of the top reaches across the die and waits for the blocks whose models carry a tree
# of their own, so it clocked most registers of the top 1.56 to 1.58 ns after the port.
export GD_CLOCK_LATENCY = 1560
endif

# ports timed against the tree that was built, and the repair after it
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL = $(GD_HOME)/syn/gd_port_clock.tcl

# timing repair runs to the end on every failing endpoint
export TNS_END_PERCENT ?= 100

# gd_solve: the solver blocks and the 128 lanes are placed by syn/gd_solve_macros.tcl, which
# syn/gd_solve_floorplan.py writes together with the die below. The operand and broadcast nets
# over the lanes need M7 and M8, so its grid adds M8 stripes, which become the supply pins of its
# abstract, and the part above it reaches them from M9 (syn/gd_blocks_pdn.tcl).
ifneq ($(filter $(GD_UNIT),gd_solve),)
export DIE_AREA            = 0 0 1219.888 1317.124
export CORE_AREA           = 2 2 1217.888 1315.124
export CORE_UTILIZATION    =
export MACRO_PLACEMENT_TCL = $(GD_HOME)/syn/gd_solve_macros.tcl
export PDN_TCL             = $(GD_HOME)/syn/gd_solve_pdn.tcl
export MAX_ROUTING_LAYER   = M8
export FASTROUTE_TCL       = $(GD_HOME)/syn/gd_solve_fastroute.tcl

# The lanes of a chain pass their sums from one block to the next with no cell between, and
# the tree reaches neighbouring lanes up to 90 ps apart. Hold repair works to a margin of
# 60 ps, so that hold still meets at BC once the sum chains are routed.
export HOLD_SLACK_MARGIN = 60
endif

# The platform's RC table gives M8 and M9 no resistance, so the power grid analysis of the final
# report stops with an error on a part whose grid reaches those layers. It is skipped there.
ifneq ($(filter $(GD_UNIT),gd_solve gd_top),)
export PWR_NETS_VOLTAGES =
export GND_NETS_VOLTAGES =
endif

# Detailed routing leaves minimum-step violations at M8 jogs across the tracks into a via (two
# on one net over the lanes of gd_solve, 194 of 209 in gd_top). syn/gd_route_repair.tcl tears up
# the nets named in the report together with every net within 1 um of a violation on the same or
# a neighbouring layer, and routes them again, up to 4 rounds while at most 500 nets are named.
ifneq ($(filter $(GD_UNIT),gd_solve gd_top),)
export POST_DETAIL_ROUTE_TCL = $(GD_HOME)/syn/gd_route_repair.tcl
endif
