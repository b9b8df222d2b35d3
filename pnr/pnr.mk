# Blocks of make pnr, each placed and routed whole from its unit of make synth

PNR_CONFIG ?= pnr/config.mk
PNR_SDC    ?= syn/chw_top.sdc

# Units of the core, each under 40,000 cells
# The synapse engine (83,373 cells) and the neuron lanes (48,655) are split further by their own
# submodules, and so is the learning engine (51,850). The four weight stages and the eight LIF
# lanes are alike, so one of each is placed. A parent's own logic is placed as a shell whose extra
# ports face its children (core_shell, core_synapse_shell, core_lanes_shell). The inbox (51,270
# cells) has no submodule but its RAM wrappers, so it is placed whole and fails the cell limit.
PNR_CORE_UNITS ?= core_shell core_seq core_mgmt core_emitter core_acc \
	core_synapse_shell core_syn_inbox core_syn_fetch core_syn_rows core_syn_unpack core_syn_weight \
	core_lanes_shell core_lif_lane
PNR_CORE_LEARNING_UNITS ?= core_learning_engine_shell core_learn_pre core_learn_sweep core_learn_cache

# Every block that is placed and routed
PNR_BLOCKS ?= router ni barrier_node barrier_root host_if $(PNR_CORE_UNITS) $(PNR_CORE_LEARNING_UNITS)

# Clock ports of each block, for the equivalence check
pnr_router_CLOCKS       := clk
pnr_ni_CLOCKS           := clk_mesh clk_core
pnr_barrier_node_CLOCKS := clk_mesh
pnr_barrier_root_CLOCKS := clk_mesh
pnr_host_if_CLOCKS      := clk_mesh clk_host
$(foreach unit,$(PNR_CORE_UNITS) $(PNR_CORE_LEARNING_UNITS),$(eval pnr_$(unit)_CLOCKS := clk))

# Cell limit of a block that is placed whole
PNR_CELL_LIMIT ?= 40000

# Blocks taken unit by unit
# Each passes when every unit in its list passes and nothing of it lies outside the units. The
# parts that lie outside are listed with their cells, and each fails the block until it is placed.
PNR_BY_UNITS ?= core core_learning tile top

pnr_core_UNITS := $(PNR_CORE_UNITS)
pnr_core_OUTSIDE :=

# The learning build changes the sequencer, the synapse engine, the lanes and the management engine,
# and none of them is placed in that form
pnr_core_learning_UNITS := $(PNR_CORE_LEARNING_UNITS)
pnr_core_learning_OUTSIDE := \
	the sequencer, synapse engine, neuron lanes, management engine and the core's own logic in \
	their learning form (LEARNING=1)

pnr_tile_UNITS := $(PNR_CORE_UNITS) ni barrier_node
pnr_tile_OUTSIDE := \
	the router at the 2x2 array's size (MESH_X=2 MESH_Y=2), of which only the 8x8 form is placed; \
	the tile's own logic (core reset synchronizer, barrier leaf)

pnr_top_UNITS := $(pnr_tile_UNITS) barrier_root
pnr_top_OUTSIDE := \
	every part of the tile outside its units (see tile); \
	the host interface at the 2x2 array's size, of which only the 8x8 form is placed; \
	the host-role NI, the host's barrier leaf and the array's own logic
