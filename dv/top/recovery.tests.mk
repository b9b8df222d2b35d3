# Error recovery, stops, repeated resets and the widest multicast tree at the top level
# A test names its scenario in tests_recovery.svh with +scenario=NAME in its ARGS.
RECOVERY_TOP_TESTS := top_watchdog_array_reset top_reset_stopped_core top_host_double_reset top_stop_during_run \
	top_broadcast

top_watchdog_array_reset_ARGS := +scenario=watchdog_array_reset +ratio=2_3 +steps=6
top_watchdog_array_reset_SEED := 41
top_reset_stopped_core_ARGS   := +scenario=reset_stopped_core +ratio=1_3 +steps=6
top_reset_stopped_core_SEED   := 42

# A dense network, so the core integrates long enough to hold a read over both resets. The test
# runs at 2:3 and at 1:4.
RECOVERY_TOP_TESTS += top_host_double_reset_1_4
DOUBLE_RESET_KNOBS := +gen_axons=1024 +gen_list_percent=100 +gen_share_percent=0 +gen_groups_max=2 \
	+gen_entries_max=40 +gen_beats_per_step=200
top_host_double_reset_ARGS     := +scenario=host_double_reset +ratio=2_3 +steps=5 $(DOUBLE_RESET_KNOBS)
top_host_double_reset_SEED     := 43
top_host_double_reset_1_4_ARGS := +scenario=host_double_reset +ratio=1_4 +steps=5 $(DOUBLE_RESET_KNOBS)
top_host_double_reset_1_4_SEED := 43

top_stop_during_run_ARGS := +scenario=stop_during_run +ratio=1_3 +steps=14 +gen_axons=128
top_stop_during_run_SEED := 44

# The tree reaches every core of a 4x4 mesh and the host
top_broadcast_ARGS   := +scenario=broadcast +ratio=2_3
top_broadcast_PARAMS := MESH_X=4 MESH_Y=4
top_broadcast_SEED   := 45
# A Verilator run would need a top-level build of its own for the 4x4 mesh
top_broadcast_SIMS   := $(SIM_TAG)

# The first core access after an array reset, in the cycles its crossing may still be reopening
RECOVERY_TOP_TESTS += top_array_reset_first_access
top_array_reset_first_access_ARGS := +scenario=array_reset_first_access +ratio=1_4
top_array_reset_first_access_SEED := 46

# A new run's release reaching a core while it walks its buffer after a stop that found it disabled,
# then a mesh reset. At 1:4 with the dense network the walk is long.
RECOVERY_TOP_TESTS += top_release_held_mesh_reset
top_release_held_mesh_reset_ARGS := +scenario=release_held_mesh_reset +ratio=1_4 +steps=4 $(DOUBLE_RESET_KNOBS)
top_release_held_mesh_reset_SEED := 47

# Registration on the top-level testbench, deferred because top.tests.mk may be read later
TESTS += $(RECOVERY_TOP_TESTS)
$(foreach test,$(RECOVERY_TOP_TESTS),$(eval $(test)_FILES = $$(TOP_TB_FILES))$(eval $(test)_TOP = $$(TOP_TB_TOP)))
$(foreach test,$(RECOVERY_TOP_TESTS),$(eval $(test)_TIMEOUT ?= $$(TOP_TIMEOUT)))
