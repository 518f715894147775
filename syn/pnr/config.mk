# Layout of one unit of Fundao-TL on ASAP7. The caller sets FDL_UNIT and
# FDL_NETLIST, the synthesized netlist of that unit.

FDL_PNR_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

export PLATFORM = asap7
export DESIGN_NAME = $(FDL_UNIT)
export DESIGN_NICKNAME = $(FDL_UNIT)

export SYNTH_NETLIST_FILES = $(FDL_NETLIST)
export VERILOG_FILES = $(FDL_NETLIST)
export SDC_FILE = $(FDL_PNR_DIR)/constraints.sdc

# Macros of the RAM wrapper, one timing model for both corners
FDL_MACROS := fakeram7_256x256 fakeram7_128x64 fakeram7_2048x39 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(FDL_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(FDL_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Pins on every track, because the wide units have more pins than every second
# track of their die edge holds
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# Resets stay cut until the clock tree is built, then this hook times them
export POST_CTS_TCL = $(FDL_PNR_DIR)/time_resets.tcl

# Floorplan. The link controller is a few dozen cells, below the smallest die that takes
# the power grid's straps, so it gets a fixed die.
ifeq ($(FDL_UNIT),fdl_link_ctrl)
  export DIE_AREA = 0 0 24 24
  export CORE_AREA = 2.16 2.16 21.84 21.84
  export PLACE_DENSITY = 0.30
else
  export CORE_UTILIZATION = 45
  export CORE_ASPECT_RATIO = 1
  export CORE_MARGIN = 2
  export PLACE_DENSITY = 0.60
endif
