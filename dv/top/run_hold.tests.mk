# Runs written just after a mesh reset: REG_RUN 0 to 10 host cycles after the pin rises, with input
# gating on and off, and a core enabled in the first host cycle after the rise, with a fast and a slow
# host clock against the mesh. The neurons have no targets, so the core's spikes in are the host's alone.
RUN_HOLD_TOP_TESTS := top_run_hold_fast_host top_run_hold_slow_host
top_run_hold_fast_host_ARGS := +scenario=run_hold +ratio=1_4 +mesh_ps=1700 +host_ps=1780 +stall_percent=0 \
	+gen_target_percent=0
top_run_hold_fast_host_SEED := 71
top_run_hold_slow_host_ARGS := +scenario=run_hold +ratio=1_4 +mesh_ps=1700 +host_ps=3450 +stall_percent=0 \
	+gen_target_percent=0
top_run_hold_slow_host_SEED := 72

# Registration on the top-level testbench, deferred because top.tests.mk may be read later
TESTS += $(RUN_HOLD_TOP_TESTS)
$(foreach test,$(RUN_HOLD_TOP_TESTS),$(eval $(test)_FILES = $$(TOP_TB_FILES))$(eval $(test)_TOP = $$(TOP_TB_TOP)))
$(foreach test,$(RUN_HOLD_TOP_TESTS),$(eval $(test)_TIMEOUT ?= $$(TOP_TIMEOUT)))
