# The 2x2 array as one layout, with the hardened core placed four times

include $(dir $(DESIGN_CONFIG))../config.mk

export DESIGN_NAME     = chw_top
export DESIGN_NICKNAME = $(PNR_BLOCK)

# The core comes from its own run as LEF, Liberty at each corner and GDS (tools/pnr.sh --hard).
export ADDITIONAL_LEFS += $(PNR_HARD_LEFS)
export ADDITIONAL_GDS  += $(PNR_HARD_GDS)

# Floorplan
# The four cores sit in a 2x2 grid with a channel between them and a margin around them, where the
# routers, NIs, barrier, tile agents and host interface are placed. Places and sizes are on a
# 2.16 um grid, which the rows, the sites and the M4 and M5 tracks all divide, so the cores' pins
# land on the array's tracks. The die follows from the core's size in its LEF. The margin holds a
# row of the bottom tiles' register files (33.6 um tall) below their cores.
export PNR_CORE_CHANNEL = 64.80
export PNR_CORE_MARGIN  = 43.20
pnr_top_die := $(shell awk -v channel=$(PNR_CORE_CHANNEL) -v margin=$(PNR_CORE_MARGIN) \
	'function up(value) { return 2.16 * int((value + 2.159) / 2.16) } \
	 /^ *SIZE/ { printf "%.2f %.2f", 2 * up(margin) + up($$2 + channel) + up($$2), \
	   2 * up(margin) + up($$4 + channel) + up($$4); exit }' \
	$(firstword $(PNR_HARD_LEFS)) /dev/null)
export DIE_AREA  = 0 0 $(pnr_top_die)
export CORE_AREA = 2.16 2.16 $(foreach size,$(pnr_top_die),$(shell awk 'BEGIN { printf "%.2f", $(size) - 2.16 }'))

export MACRO_PLACEMENT_TCL = $(dir $(DESIGN_CONFIG))macros.tcl
export PDN_TCL             = $(dir $(DESIGN_CONFIG))pdn.tcl
export PLACE_DENSITY       = 0.55
