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
FDL_MACRO_SHAPES := fakeram7_256x256 fakeram7_128x64 fakeram7_2048x39 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(FDL_MACRO_SHAPES),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(FDL_MACRO_SHAPES),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Hold into the DMA bridge's parking RAM rests on the wire delay of the long
# write-data nets, because the macro's clock arrives after that of the flops
# that drive them. Routing takes up to half of the estimated delay (about 20 ps)
# off these nets, so hold is repaired once more on the extracted wires after
# detailed routing. The earlier repairs aim at 20 ps to keep that last one small.
ifeq ($(FDL_UNIT),fdl_dma_bridge)
export HOLD_SLACK_MARGIN = 20
export POST_DETAIL_ROUTE_TCL = $(FDL_PNR_DIR)/routed_hold.tcl
export FDL_ROUTED_HOLD_MARGIN = 10
endif

# Resets stay cut until the clock tree is built, then this hook times them
export POST_CTS_TCL = $(FDL_PNR_DIR)/time_resets.tcl

# Pins of these macros are entered on M4 from the side, never by a via from M5
export FDL_EDGE_PIN_MACROS = fakeregfile_128x64
export PRE_GLOBAL_ROUTE_TCL = $(FDL_PNR_DIR)/macro_pin_access.tcl

# Floorplan. A unit gets the larger of two square cores: one that its cells
# fill to 45%, and one whose edge holds a pin on every second track (about
# ten pins a micrometre of perimeter, with some room to spare). The core is
# never under 20 um, because the power straps need that much. The caller
# passes the cell area and port bits of the netlist.
FDL_CORE_SIDE := $(shell awk -v area=$(FDL_CELL_AREA) -v pins=$(FDL_PORT_BITS) 'BEGIN { \
  side = sqrt(area / 0.45); \
  if (pins / 35 > side) side = pins / 35; \
  if (side < 20) side = 20; \
  printf "%.1f", side }')
FDL_DIE_SIDE := $(shell awk -v side=$(FDL_CORE_SIDE) 'BEGIN { printf "%.1f", side + 4 }')
export DIE_AREA = 0 0 $(FDL_DIE_SIDE) $(FDL_DIE_SIDE)
export CORE_AREA = 2 2 $(shell awk -v side=$(FDL_CORE_SIDE) 'BEGIN { printf "%.1f %.1f", side + 2, side + 2 }')
export PLACE_DENSITY = 0.60

# The transmit queues' payload macros stand in columns whose edges carry some
# 6,500 nets, and with a halo of 2 um global routing overflowed beside them
ifeq ($(FDL_UNIT),fdl_tx_queues)
export MACRO_PLACE_HALO = 4 4
endif

# The same holds for the DMA bridge's parking RAMs, over which the detailed
# router left some 700 violations with a halo of 2 um
ifeq ($(FDL_UNIT),fdl_dma_bridge)
export MACRO_PLACE_HALO = 4 4
endif
