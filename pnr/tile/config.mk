# One tile of the mesh as a hard block, with the hardened core placed in it

include $(dir $(DESIGN_CONFIG))../config.mk

export DESIGN_NAME     = chw_tile
export DESIGN_NICKNAME = $(PNR_BLOCK)

# The core comes from its own run as LEF, Liberty at each corner and GDS.
export ADDITIONAL_LEFS += $(PNR_HARD_LEFS)
export ADDITIONAL_GDS  += $(PNR_HARD_GDS)

# Floorplan
# The core sits in the north-east corner of the tile. The router, NI, tile agent and barrier node
# take the strip below it, which faces every pin of the core, and the column to its west, which
# carries the north link. The router sits where the two meet, by the west and south links. The
# core's corner is on the 2.16 um grid of the rows, the sites and the M4 and M5 tracks, so its
# pins land on the tile's tracks, and so is the die, so that the tile's pins land on the array's.
# The strip and the column each give the south-west corner's first 10.8 um to the barrier tree's
# pins (pnr/tile/pins.tcl), and the links take the 43.2 um and 51.84 um beyond it.
export PNR_TILE_CORNER = 10.80
export PNR_TILE_STRIP  = 64.80
export PNR_TILE_COLUMN = 56.16
pnr_tile_die := $(shell awk -v strip=$(PNR_TILE_STRIP) -v column=$(PNR_TILE_COLUMN) \
	'function up(value) { return 2.16 * int((value + 2.159) / 2.16) } \
	 /^ *SIZE/ { printf "%.2f %.2f", up(up(2.16 + column) + $$2 + 2.16), up(up(2.16 + strip) + $$4 + 2.16); exit }' \
	$(firstword $(PNR_HARD_LEFS)) /dev/null)
export DIE_AREA  = 0 0 $(pnr_tile_die)
export CORE_AREA = 2.16 2.16 $(foreach size,$(pnr_tile_die),$(shell awk 'BEGIN { printf "%.2f", $(size) - 2.16 }'))

export MACRO_PLACEMENT_TCL = $(dir $(DESIGN_CONFIG))macros.tcl
export IO_CONSTRAINTS      = $(dir $(DESIGN_CONFIG))pins.tcl
export PDN_TCL             = $(dir $(DESIGN_CONFIG))pdn.tcl
export PLACE_DENSITY       = 0.55
