# Hard blocks of make pnr: the core of each build, the tile with the hardened core inside it, and the
# 2x2 array of four hardened tiles

PNR_SDC ?= syn/chw_top.sdc

# The two builds differ only in the core, so the learning build's core is laid out on its own and the
# tile and the array are the inference build's. PNR_BUILD=inference or PNR_BUILD=learning lays out
# one build's blocks alone.
PNR_BUILD ?= both
pnr_both_BLOCKS      := core core_learning tile top_2x2
pnr_inference_BLOCKS := core tile top_2x2
pnr_learning_BLOCKS  := core_learning
PNR_BLOCKS ?= $(pnr_$(PNR_BUILD)_BLOCKS)

# Each block is a unit of make synth (_UNIT), with its layout settings (_CONFIG), the clock ports
# for the equivalence check (_CLOCKS), the block hardened before it that it places (_HARD) and the
# module that this stands for (_BOXES), which the equivalence check compares at its pins, and the
# active-low resets from which the check compares the block, where synthesis joined registers
# that are equal only from the reset on (_RESETS). A block
# with _FLAT is timed again with its hard blocks flat, and that timing gives its link hold and reset
# bound.
pnr_core_UNIT   := core
pnr_core_CONFIG := pnr/core/config.mk
pnr_core_CLOCKS := clk

pnr_core_learning_UNIT   := core_learning
pnr_core_learning_CONFIG := pnr/core/config.mk
pnr_core_learning_CLOCKS := clk

pnr_tile_UNIT   := tile_2x2_hard
pnr_tile_CONFIG := pnr/tile/config.mk
pnr_tile_CLOCKS := clk_mesh clk_core
pnr_tile_HARD   := core
pnr_tile_BOXES  := chw_core
pnr_tile_RESETS := rst_core_n rst_mesh_n

pnr_top_2x2_UNIT   := top_2x2_hard
pnr_top_2x2_CONFIG := pnr/top/config.mk
pnr_top_2x2_CLOCKS := clk_mesh clk_core[0] clk_core[1] clk_core[2] clk_core[3] clk_host
pnr_top_2x2_HARD   := tile
pnr_top_2x2_BOXES  := chw_tile
pnr_top_2x2_FLAT   := 1

# The tile of the 2x2 array with the core as a cell of the core's routed abstract at the slow corner.
# It takes its place from straps, so the one netlist serves all four places.
synth_tile_2x2_hard_TOP            := chw_tile
synth_tile_2x2_hard_FILES          := $(synth_tile_2x2_FILES)
synth_tile_2x2_hard_PARAMS         := $(synth_tile_2x2_PARAMS)
synth_tile_2x2_hard_ABSTRACT_LIBS   = $(PNR_DIR)/core/results/asap7/core/base/chw_core_WC.lib

# The 2x2 array with the tile as a cell of the tile's routed abstract, and the host interface, the
# host's NI, node and leaf and the barrier root in gates. Each tile's first reset stage flop is kept
# in a module of its own, because synthesis would otherwise join the equal flops into one, which
# cannot sit beside every tile.
synth_top_2x2_hard_TOP            := chw_top
synth_top_2x2_hard_FILES          := $(synth_top_2x2_FILES)
synth_top_2x2_hard_PARAMS         := $(synth_top_2x2_PARAMS)
synth_top_2x2_hard_KEEP           := chw_reset_stage
synth_top_2x2_hard_ABSTRACT_LIBS   = $(PNR_DIR)/tile/results/asap7/tile/base/chw_tile_WC.lib
