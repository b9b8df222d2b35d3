# Synthesis and timing at the slow corner (make synth), included by the top Makefile

SYNTH_DIR     ?= $(BUILD)/synth
SYNTH_SDC     ?= syn/chw_top.sdc
SYNTH_MACROS  ?= rtl/macros
SYNTH_THREADS ?= 4

# Each distinct unit once, then the arrays, in which the core, the tile and the host interface
# stand as cells of their timing abstracts. The abstracts come from the units' netlists under the
# same constraints, so a unit comes before every unit that names it in its _ABSTRACTS.
SYNTH_UNITS ?= router ni barrier_node barrier_root core core_learning host_if tile top host_if_2x2 tile_2x2 top_2x2

synth_router_TOP    := chw_router
synth_router_FILES  := rtl/common.f rtl/macros.f rtl/mesh.f
synth_router_PARAMS := MESH_X=8 MESH_Y=8

synth_ni_TOP    := chw_ni
synth_ni_FILES  := rtl/common.f rtl/macros.f rtl/mesh.f rtl/mesh/ni_barrier.f
synth_ni_PARAMS := HOST_ROLE=0

# A node with both children has the widest sum
synth_barrier_node_TOP    := chw_barrier_node
synth_barrier_node_FILES  := rtl/common.f rtl/macros.f rtl/mesh.f rtl/mesh/ni_barrier.f
synth_barrier_node_PARAMS := HAS_EAST=1 HAS_NORTH=1

synth_barrier_root_TOP    := chw_barrier_root
synth_barrier_root_FILES  := rtl/common.f rtl/macros.f rtl/mesh.f rtl/mesh/ni_barrier.f
synth_barrier_root_PARAMS :=

synth_core_TOP    := chw_core
synth_core_FILES  := rtl/common.f rtl/macros.f rtl/core/core.f
synth_core_PARAMS :=
synth_core_MODEL  := 1

# Units of the core, each on its own top for make pnr, with the parameters the core gives them
synth_core_seq_TOP    := chw_core_seq
synth_core_seq_FILES  := $(synth_core_FILES)
synth_core_seq_PARAMS := LEARNING=0

synth_core_synapse_TOP    := chw_synapse_engine
synth_core_synapse_FILES  := $(synth_core_FILES)
synth_core_synapse_PARAMS := LEARNING=0

synth_core_acc_TOP    := chw_dendrite_acc
synth_core_acc_FILES  := $(synth_core_FILES)
synth_core_acc_PARAMS :=

synth_core_lanes_TOP    := chw_neuron_lanes
synth_core_lanes_FILES  := $(synth_core_FILES)
synth_core_lanes_PARAMS := LEARNING=0

synth_core_emitter_TOP    := chw_spike_emitter
synth_core_emitter_FILES  := $(synth_core_FILES)
synth_core_emitter_PARAMS :=

synth_core_mgmt_TOP    := chw_mgmt_engine
synth_core_mgmt_FILES  := $(synth_core_FILES)
synth_core_mgmt_PARAMS := LEARNING=0

synth_core_learning_engine_TOP    := chw_learning_engine
synth_core_learning_engine_FILES  := $(synth_core_FILES)
synth_core_learning_engine_PARAMS :=

# Units of the synapse engine, of the neuron lanes and of the learning engine, which are past
# 40,000 cells on their own. The four weight stages and the eight LIF lanes are alike, so one of
# each stands for them.
synth_core_syn_inbox_TOP    := chw_inbox
synth_core_syn_inbox_FILES  := $(synth_core_FILES)
synth_core_syn_inbox_PARAMS :=

synth_core_syn_fetch_TOP    := chw_syn_fetch
synth_core_syn_fetch_FILES  := $(synth_core_FILES)
synth_core_syn_fetch_PARAMS :=

synth_core_syn_rows_TOP    := chw_syn_rows
synth_core_syn_rows_FILES  := $(synth_core_FILES)
synth_core_syn_rows_PARAMS :=

synth_core_syn_unpack_TOP    := chw_syn_unpack
synth_core_syn_unpack_FILES  := $(synth_core_FILES)
synth_core_syn_unpack_PARAMS := LEARNING=0

synth_core_syn_weight_TOP    := chw_syn_weight
synth_core_syn_weight_FILES  := $(synth_core_FILES)
synth_core_syn_weight_PARAMS :=

synth_core_lif_lane_TOP    := chw_lif_lane
synth_core_lif_lane_FILES  := $(synth_core_FILES)
synth_core_lif_lane_PARAMS :=

synth_core_learn_pre_TOP    := chw_learn_pre
synth_core_learn_pre_FILES  := $(synth_core_FILES)
synth_core_learn_pre_PARAMS :=

synth_core_learn_sweep_TOP    := chw_learn_sweep
synth_core_learn_sweep_FILES  := $(synth_core_FILES)
synth_core_learn_sweep_PARAMS :=

synth_core_learn_cache_TOP    := chw_learn_cache
synth_core_learn_cache_FILES  := $(synth_core_FILES)
synth_core_learn_cache_PARAMS :=

# Own logic of the core and of its split units, each synthesized with its child units as black
# boxes (_BOXES). make pnr places it as a shell whose extra ports face the children.
synth_core_shell_TOP    := chw_core
synth_core_shell_FILES  := $(synth_core_FILES)
synth_core_shell_PARAMS := LEARNING=0
synth_core_shell_BOXES  := chw_core_seq chw_synapse_engine chw_dendrite_acc chw_neuron_lanes \
	chw_spike_emitter chw_mgmt_engine

synth_core_synapse_shell_TOP    := chw_synapse_engine
synth_core_synapse_shell_FILES  := $(synth_core_FILES)
synth_core_synapse_shell_PARAMS := LEARNING=0
synth_core_synapse_shell_BOXES  := chw_inbox chw_syn_fetch chw_syn_rows chw_syn_unpack chw_syn_weight

synth_core_lanes_shell_TOP    := chw_neuron_lanes
synth_core_lanes_shell_FILES  := $(synth_core_FILES)
synth_core_lanes_shell_PARAMS := LEARNING=0
synth_core_lanes_shell_BOXES  := chw_lif_lane

synth_core_learning_engine_shell_TOP    := chw_learning_engine
synth_core_learning_engine_shell_FILES  := $(synth_core_FILES)
synth_core_learning_engine_shell_PARAMS :=
synth_core_learning_engine_shell_BOXES  := chw_learn_pre chw_learn_sweep chw_learn_cache

# The learning build's core, timed at the same core clock
synth_core_learning_TOP    := chw_core
synth_core_learning_FILES  := $(synth_core_FILES)
synth_core_learning_PARAMS := LEARNING=1

synth_host_if_TOP    := chw_host_if
synth_host_if_FILES  := rtl/common.f rtl/macros.f rtl/mesh.f rtl/mesh/ni_barrier.f rtl/host/host.f
synth_host_if_PARAMS := MESH_X=8 MESH_Y=8 ERROR_INC_W=9
synth_host_if_MODEL  := 1

# The tile takes its place from straps, so one netlist serves all tiles of an array. An abstract
# stands for its unit whatever parameters an instance gives, so each unit here is built with
# exactly the values that the array passes (chw_mesh and chw_top).
synth_tile_TOP       := chw_tile
synth_tile_FILES     := rtl/common.f rtl/macros.f rtl/mesh.f rtl/mesh/ni_barrier.f rtl/top/chw_tile.sv rtl/core/chw_core.sv
synth_tile_PARAMS    := MESH_X=8 MESH_Y=8 WEST_SPIKE_CREDITS=4 WEST_MGMT_CREDITS=2
synth_tile_ABSTRACTS := core
synth_tile_MODEL     := 1

synth_top_TOP       := chw_top
synth_top_FILES     := rtl/common.f rtl/macros.f rtl/mesh.f rtl/mesh/ni_barrier.f rtl/host/host.f rtl/top.f
synth_top_PARAMS    := MESH_X=8 MESH_Y=8 LEARNING=0
synth_top_ABSTRACTS := tile host_if

# The 2x2 array shares the core, and its tile and host interface are built for its size
synth_host_if_2x2_TOP    := chw_host_if
synth_host_if_2x2_FILES  := $(synth_host_if_FILES)
synth_host_if_2x2_PARAMS := MESH_X=2 MESH_Y=2 ERROR_INC_W=5
synth_host_if_2x2_MODEL  := 1

synth_tile_2x2_TOP       := chw_tile
synth_tile_2x2_FILES     := $(synth_tile_FILES)
synth_tile_2x2_PARAMS    := MESH_X=2 MESH_Y=2 WEST_SPIKE_CREDITS=4 WEST_MGMT_CREDITS=2
synth_tile_2x2_ABSTRACTS := core
synth_tile_2x2_MODEL     := 1

synth_top_2x2_TOP       := chw_top
synth_top_2x2_FILES     := $(synth_top_FILES)
synth_top_2x2_PARAMS    := MESH_X=2 MESH_Y=2 LEARNING=0
synth_top_2x2_ABSTRACTS := tile_2x2 host_if_2x2

# $(call SYN_SYNTH,unit)
SYN_SYNTH = SYN="$(SYN)" SYN_CLOCK_GATE="$(SYN_CLOCK_GATE)" tools/synth.sh --top $(synth_$(1)_TOP) \
	--files "$(synth_$(1)_FILES)" --params "$(synth_$(1)_PARAMS)" --keep "$(synth_$(1)_KEEP)" \
	--abstracts "$(foreach unit,$(synth_$(1)_ABSTRACTS),$(SYNTH_DIR)/$(unit)/abstract.lib)" \
	--model "$(or $(synth_$(1)_MODEL),0)" \
	--sdc $(SYNTH_SDC) --macros $(SYNTH_MACROS) --threads $(SYNTH_THREADS) --out $(SYNTH_DIR)/$(1)

.PHONY: synth

# Every unit runs even after a failure, and the summary fails on a failed run or a negative slack
synth: FORCE
	@status=0; \
	$(foreach unit,$(SYNTH_UNITS),echo "synth: $(unit) ($(synth_$(unit)_TOP) $(synth_$(unit)_PARAMS))"; \
	  $(call SYN_SYNTH,$(unit)) || status=1;) \
	tools/synth.sh summary --dir $(SYNTH_DIR) --units "$(SYNTH_UNITS)" || status=1; \
	if [ $$status -ne 0 ]; then echo "synth: FAIL (table in $(SYNTH_DIR)/summary.txt)"; exit 1; fi; \
	echo "synth: PASS (table in $(SYNTH_DIR)/summary.txt)"
