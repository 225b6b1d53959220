# ==============================================================================
# config.mk: OpenROAD-flow-scripts settings for one unit
# ==============================================================================

# The repository Makefile sets GZ_ROOT, GZ_UNIT, GZ_TOP and GZ_NETLIST and runs
# the flow from the synthesized netlist, so the flow does no synthesis.

# ------------------------------------------------------------------------------
# Design
# ------------------------------------------------------------------------------

export PLATFORM            = asap7
export DESIGN_NAME         = $(GZ_TOP)
export DESIGN_NICKNAME     = $(GZ_UNIT)
export SYNTH_NETLIST_FILES = $(GZ_NETLIST)
export VERILOG_FILES       = $(GZ_NETLIST)
export SDC_FILE            = $(GZ_ROOT)/syn/gz_ifu.sdc

# ------------------------------------------------------------------------------
# Corners
# ------------------------------------------------------------------------------

export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ------------------------------------------------------------------------------
# Macros
# ------------------------------------------------------------------------------

# Every macro that has a simulation model in rtl/macros is offered to the
# flow. The fakeram7 and fakeregfile Liberty files hold one corner only, so
# both corners time the macros alike.
GZ_MACROS := $(notdir $(basename $(wildcard $(GZ_ROOT)/rtl/macros/*.sv)))

export ADDITIONAL_LEFS  = $(foreach macro,$(GZ_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS  = $(foreach macro,$(GZ_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY  = fake.*

# The fakeram7 macros have all their pins on M4 along one long edge, and a
# 2 um halo left too few tracks to reach them where macros stand in
# columns. A 5 um halo keeps a channel of 10 um between neighbours for pin
# access and the macro power straps.
export MACRO_PLACE_HALO = 5 5

# ------------------------------------------------------------------------------
# Floorplan and placement
# ------------------------------------------------------------------------------

# The units have thousands of port bits, so pins take every track and the
# die is sized for its edge as much as for its cells.
export CORE_UTILIZATION  ?= 30
export CORE_ASPECT_RATIO  = 1
export CORE_MARGIN        = 2
export PLACE_DENSITY     ?= 0.60
export PLACE_PINS_ARGS    = -min_distance 1 -min_distance_in_tracks
