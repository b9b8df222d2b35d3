# Synthesis and timing at the slow corner (make synth), included by the top Makefile

SYNTH_DIR     ?= $(BUILD)/synth
SYNTH_SDC     ?= syn/chw_top.sdc
SYNTH_MACROS  ?= rtl/macros
SYNTH_THREADS ?= $(JOBS)

# Units on their own tops, then the array
SYNTH_UNITS ?= router ni barrier_node barrier_root host_if core top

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

synth_host_if_TOP    := chw_host_if
synth_host_if_FILES  := rtl/common.f rtl/macros.f rtl/mesh.f rtl/mesh/ni_barrier.f rtl/host/host.f
synth_host_if_PARAMS := MESH_X=8 MESH_Y=8

synth_core_TOP    := chw_core
synth_core_FILES  := rtl/common.f rtl/macros.f rtl/core/core.f
synth_core_PARAMS :=

# The array is built with one core and one router for all tiles, so that 64 tiles fit in memory
synth_top_TOP    := chw_top
synth_top_FILES  := rtl/chw_inference.f
synth_top_PARAMS := MESH_X=8 MESH_Y=8 LEARNING=0
synth_top_KEEP   := chw_core chw_router

# $(call SYN_SYNTH,unit)
SYN_SYNTH = SYN="$(SYN)" SYN_CLOCK_GATE="$(SYN_CLOCK_GATE)" tools/synth.sh --top $(synth_$(1)_TOP) \
	--files "$(synth_$(1)_FILES)" --params "$(synth_$(1)_PARAMS)" --keep "$(synth_$(1)_KEEP)" \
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
