# The 2x2 array as one layout, with the hardened tile placed four times

include $(dir $(DESIGN_CONFIG))../config.mk

export DESIGN_NAME     = chw_top
export DESIGN_NICKNAME = $(PNR_BLOCK)

# The tile comes from its own run as LEF, Liberty at each corner and GDS, which holds the core's.
export ADDITIONAL_LEFS += $(PNR_HARD_LEFS)
export ADDITIONAL_GDS  += $(PNR_HARD_GDS)

# Floorplan
# The four tiles sit in a 2x2 grid by their row and column in the mesh, with a channel between them
# that each link and barrier wire crosses. The host interface, the host's NI, node and leaf and the
# barrier root take the margin west of column 0, beside the west port of router (0,0), and the
# barrier tree runs in the south margin and the channel between the rows. Places and sizes are on
# the 2.16 um grid of the rows, the sites and the M4 and M5 tracks, so the tiles' pins land on the
# array's tracks. The die follows from the tile's size in its LEF.
export PNR_TILE_CHANNEL = 21.60
export PNR_WEST_MARGIN  = 64.80
export PNR_SOUTH_MARGIN = 43.20
export PNR_EDGE_MARGIN  = 10.80
pnr_top_die := $(shell awk -v channel=$(PNR_TILE_CHANNEL) -v west=$(PNR_WEST_MARGIN) \
	-v south=$(PNR_SOUTH_MARGIN) -v edge=$(PNR_EDGE_MARGIN) \
	'function up(value) { return 2.16 * int((value + 2.159) / 2.16) } \
	 /^ *SIZE/ { printf "%.2f %.2f", up(west) + up($$2 + channel) + up($$2) + up(edge), \
	   up(south) + up($$4 + channel) + up($$4) + up(edge); exit }' \
	$(firstword $(PNR_HARD_LEFS)) /dev/null)
export DIE_AREA  = 0 0 $(pnr_top_die)
export CORE_AREA = 2.16 2.16 $(foreach size,$(pnr_top_die),$(shell awk 'BEGIN { printf "%.2f", $(size) - 2.16 }'))

export MACRO_PLACEMENT_TCL = $(dir $(DESIGN_CONFIG))macros.tcl
export PDN_TCL             = $(dir $(DESIGN_CONFIG))pdn.tcl
export POST_GLOBAL_PLACE_TCL = $(dir $(DESIGN_CONFIG))stages.tcl
export PLACE_DENSITY       = 0.55

# The platform gives M8 no resistance, so the flow's IR drop analysis refuses the array's M8 grid
# (PSM-0021) and stops the final report. It is left out of the array's run.
export PWR_NETS_VOLTAGES =
export GND_NETS_VOLTAGES =

# Pins of the tiles toward their neighbours, whose hold the figures give over every link and barrier
# wire, and the raw reset whose bound into every reset stage they give, tiles included
export PNR_LINK_PINS     = link_* parent_node_* node_parent_* node_child_* east_node_* north_node_*
export PNR_STAGED_RESETS = rst_mesh_n
