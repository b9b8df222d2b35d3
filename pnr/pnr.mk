# Blocks of make pnr, each placed and routed whole from its unit of make synth

# The units under 40,000 cells
PNR_BLOCKS ?= router ni barrier_node barrier_root host_if
PNR_CONFIG ?= pnr/config.mk
PNR_SDC    ?= syn/chw_top.sdc

# Clock ports of each block, for the equivalence check
pnr_router_CLOCKS       := clk
pnr_ni_CLOCKS           := clk_mesh clk_core
pnr_barrier_node_CLOCKS := clk_mesh
pnr_barrier_root_CLOCKS := clk_mesh
pnr_host_if_CLOCKS      := clk_mesh clk_host

# Blocks past 40,000 cells that no run takes yet, each with its reason. Each one fails make pnr
# until it is taken at a reduced size or unit by unit.
PNR_NOT_TAKEN ?= core tile top
pnr_core_REASON := 166,404 cells with 86 SRAM macros, not yet split into units or reduced
pnr_tile_REASON := the core and the tile's mesh units, 204,112 cells in the 2x2 build
pnr_top_REASON  := the whole array
