# one design unit of either build, from its gate netlist to GDS on ASAP7
GD_HOME    := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)
GD_UNIT    ?= gd_top
GD_VARIANT ?= obs1
GD_NETLIST ?= $(GD_HOME)/build/pnr/$(GD_VARIANT)/$(GD_UNIT)/synth/$(GD_UNIT).v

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

# floorplan
export CORE_UTILIZATION ?= 45
export PLACE_DENSITY    ?= 0.60
export CORE_ASPECT_RATIO ?= 1
export CORE_MARGIN      ?= 2
export MACRO_PLACE_HALO ?= 2 2

# The units with many macros get a lower utilization, so that the channels between the
# macros keep room for the cells that feed them.
ifneq ($(filter $(GD_UNIT),gd_bank gd_lutb gd_cap gd_solve gd_top),)
export CORE_UTILIZATION = 30
endif

# The register-file macros carry a signal pin every 0.144 um along one edge, many of them in
# line with the macro's own M4 supply straps, and the router leaves violations at these pins.
# A wide halo and a low utilization bring their number down, but not to zero.
ifneq ($(filter $(GD_UNIT),gd_bank),)
export CORE_UTILIZATION = 20
export MACRO_PLACE_HALO = 10 10
endif

# timing repair runs to the end on every failing endpoint
export TNS_END_PERCENT ?= 100
