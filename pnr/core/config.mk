# The core as one hard block, in the inference or the learning build

include $(dir $(DESIGN_CONFIG))../config.mk

export DESIGN_NAME     = chw_core
export DESIGN_NICKNAME = $(PNR_BLOCK)

# The SRAM macros take most of the area, so the floorplan is sized by them.
export CORE_UTILIZATION  = 30
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.60

# The block keeps M7 free, where the array's power stripes cross it and meet the block's M6 pins.
export MAX_ROUTING_LAYER = M6

export POST_FLOORPLAN_TCL = $(dir $(DESIGN_CONFIG))output_limits.tcl

# The routed wires at the SRAM macros' data pins take up to about 10 ps more hold than the global
# route's estimate, on which hold is repaired, so the core's repair keeps 20 ps in hand.
export HOLD_SLACK_MARGIN = 20

# Every pin on the south edge, which faces the router and NI of the tile that places the core
export PLACE_PINS_ARGS = -exclude left:* -exclude right:* -exclude top:*
