# Synthesis and timing at the slow corner (make synth), included by the top Makefile

SYNTH_DIR     ?= $(BUILD)/synth
SYNTH_SDC     ?= syn/chw_top.sdc
SYNTH_MACROS  ?= rtl/macros
SYNTH_THREADS ?= $(JOBS)

# Each distinct unit once, then the arrays, in which the core, the tile and the host interface
# stand as cells of their timing abstracts. The abstracts come from the units' netlists under the
# same constraints, so a unit comes before every unit that names it in its _ABSTRACTS.
SYNTH_UNITS ?= router ni ni_host barrier_node barrier_root barrier_leaf core core_learning host_if tile top \
	host_if_2x2 tile_2x2 top_2x2

# Units whose abstracts the boundary check reads: no combinational arc may run from an input to an
# output of one of them, but for the arcs kept by design in syn/chw_boundaries.tsv
SYNTH_BOUNDARY_UNITS ?= router ni ni_host barrier_node barrier_root barrier_leaf core core_learning \
	host_if tile host_if_2x2 tile_2x2
SYNTH_BOUNDARY_KEPT  ?= syn/chw_boundaries.tsv

synth_router_TOP    := chw_router
synth_router_FILES  := rtl/common.f rtl/macros.f rtl/mesh.f
synth_router_PARAMS := MESH_X=8 MESH_Y=8
synth_router_MODEL  := 1

synth_ni_TOP    := chw_ni
synth_ni_FILES  := rtl/common.f rtl/macros.f rtl/mesh.f rtl/mesh/ni_barrier.f
synth_ni_PARAMS := HOST_ROLE=0
synth_ni_MODEL  := 1

# The host's interface, which the array holds in its own logic, built here for its abstract
synth_ni_host_TOP    := chw_ni
synth_ni_host_FILES  := $(synth_ni_FILES)
synth_ni_host_PARAMS := HOST_ROLE=1
synth_ni_host_MODEL  := 1

# A node with both children has the widest sum
synth_barrier_node_TOP    := chw_barrier_node
synth_barrier_node_FILES  := rtl/common.f rtl/macros.f rtl/mesh.f rtl/mesh/ni_barrier.f
synth_barrier_node_PARAMS := HAS_EAST=1 HAS_NORTH=1
synth_barrier_node_MODEL  := 1

synth_barrier_root_TOP    := chw_barrier_root
synth_barrier_root_FILES  := rtl/common.f rtl/macros.f rtl/mesh.f rtl/mesh/ni_barrier.f
synth_barrier_root_PARAMS :=
synth_barrier_root_MODEL  := 1

synth_barrier_leaf_TOP    := chw_barrier_leaf
synth_barrier_leaf_FILES  := rtl/common.f rtl/macros.f rtl/mesh.f rtl/mesh/ni_barrier.f
synth_barrier_leaf_PARAMS :=
synth_barrier_leaf_MODEL  := 1

synth_core_TOP    := chw_core
synth_core_FILES  := rtl/common.f rtl/macros.f rtl/core/core.f
synth_core_PARAMS :=
synth_core_MODEL  := 1

# The learning build's core, timed at the same core clock
synth_core_learning_TOP    := chw_core
synth_core_learning_FILES  := $(synth_core_FILES)
synth_core_learning_PARAMS := LEARNING=1
synth_core_learning_MODEL  := 1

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

# Each tile's first reset stage flop stays a module of its own, so that synthesis does not join the
# equal flops of all tiles into one
synth_top_TOP       := chw_top
synth_top_FILES     := rtl/common.f rtl/macros.f rtl/mesh.f rtl/mesh/ni_barrier.f rtl/host/host.f rtl/top.f
synth_top_PARAMS    := MESH_X=8 MESH_Y=8 LEARNING=0
synth_top_ABSTRACTS := tile host_if
synth_top_KEEP      := chw_reset_stage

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
synth_top_2x2_KEEP      := chw_reset_stage

# $(call SYN_SYNTH,unit)
# A unit may also take abstracts by path (_ABSTRACT_LIBS), and SYNTH_MODELS=0 skips every unit's own
# abstract, which only make synth's arrays read.
SYNTH_MODELS ?= 1
SYN_SYNTH = SYN="$(SYN)" SYN_CLOCK_GATE="$(SYN_CLOCK_GATE)" tools/synth.sh --top $(synth_$(1)_TOP) \
	--files "$(synth_$(1)_FILES)" --params "$(synth_$(1)_PARAMS)" --keep "$(synth_$(1)_KEEP)" \
	--abstracts "$(foreach unit,$(synth_$(1)_ABSTRACTS),$(SYNTH_DIR)/$(unit)/abstract.lib) $(synth_$(1)_ABSTRACT_LIBS)" \
	--model "$(if $(filter 1,$(SYNTH_MODELS)),$(or $(synth_$(1)_MODEL),0),0)" \
	--sdc $(SYNTH_SDC) --macros $(SYNTH_MACROS) --threads $(SYNTH_THREADS) --out $(SYNTH_DIR)/$(1)

.PHONY: synth

# Every unit runs even after a failure, and the summary fails on a failed run or a negative slack.
# The boundary check reads the abstracts of the units of this run that it covers.
synth_boundary_run = $(filter $(SYNTH_BOUNDARY_UNITS),$(SYNTH_UNITS))

synth: FORCE
	@status=0; \
	$(foreach unit,$(SYNTH_UNITS),echo "synth: $(unit) ($(synth_$(unit)_TOP) $(synth_$(unit)_PARAMS))"; \
	  $(call SYN_SYNTH,$(unit)) || status=1;) \
	tools/synth.sh summary --dir $(SYNTH_DIR) --units "$(SYNTH_UNITS)" || status=1; \
	$(if $(synth_boundary_run),python3 tools/check_boundaries.py --dir $(SYNTH_DIR) \
	  --units "$(synth_boundary_run)" --kept $(SYNTH_BOUNDARY_KEPT) \
	  --out $(SYNTH_DIR)/boundaries.txt || status=1;) \
	if [ $$status -ne 0 ]; then echo "synth: FAIL (tables in $(SYNTH_DIR)/summary.txt and boundaries.txt)"; exit 1; fi; \
	echo "synth: PASS (tables in $(SYNTH_DIR)/summary.txt and boundaries.txt)"
