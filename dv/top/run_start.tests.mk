# Runs written just after a mesh reset or during an array reset, each test in tests_run_start.svh
RUN_START_TOP_TESTS := top_run_after_mesh_reset_1760 top_run_after_mesh_reset_3450 top_enable_after_mesh_reset

# The host at 1.76 ns and at 3.45 ns against a mesh of 1.70 ns, every core disabled, at 1:4 and at
# 1:1
top_run_after_mesh_reset_1760_ARGS := +scenario=run_after_mesh_reset +ratio=1_4 +mesh_ps=1700 +host_ps=1760
top_run_after_mesh_reset_1760_SEED := 81
top_run_after_mesh_reset_3450_ARGS := +scenario=run_after_mesh_reset +ratio=1_1 +mesh_ps=1700 +host_ps=3450
top_run_after_mesh_reset_3450_SEED := 82

# Core (0,0) at 1:4 (6.8 ns) with the host at 1.78 ns. Its neurons have no targets, so the spikes it
# counts in are the host's alone.
top_enable_after_mesh_reset_ARGS := +scenario=enable_after_mesh_reset +ratio=1_4 +mesh_ps=1700 +host_ps=1780 \
	+gen_axons=128 +gen_target_percent=0
top_enable_after_mesh_reset_SEED := 83

# Registration on the top-level testbench, deferred because top.tests.mk may be read later
TESTS += $(RUN_START_TOP_TESTS)
$(foreach test,$(RUN_START_TOP_TESTS),$(eval $(test)_FILES = $$(TOP_TB_FILES))$(eval $(test)_TOP = $$(TOP_TB_TOP)))
$(foreach test,$(RUN_START_TOP_TESTS),$(eval $(test)_TIMEOUT ?= $$(TOP_TIMEOUT)))
