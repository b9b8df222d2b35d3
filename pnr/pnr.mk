# Blocks of make pnr, each placed and routed whole from its unit of make synth

# The units under 40,000 cells. The core (166,404 cells with 86 SRAM macros), the tile and the
# arrays are larger, and are not placed and routed yet.
PNR_BLOCKS ?= router ni barrier_node barrier_root host_if
PNR_CONFIG ?= pnr/config.mk
PNR_SDC    ?= syn/chw_top.sdc

# Clock ports of each block, for the equivalence check
pnr_router_CLOCKS       := clk
pnr_ni_CLOCKS           := clk_mesh clk_core
pnr_barrier_node_CLOCKS := clk_mesh
pnr_barrier_root_CLOCKS := clk_mesh
pnr_host_if_CLOCKS      := clk_mesh clk_host
