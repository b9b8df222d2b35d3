# Disabled cores slower than the mesh, each test in tests_disabled_release.svh
DISABLED_RELEASE_TOP_TESTS := top_enable_while_behind_s4 top_enable_while_behind_s5 top_disabled_runs_1_3_1_4 \
	top_disabled_runs_1_2

# One core alone at 1:4, the host and the other cores near the mesh rate. Its 72 axons have lists of up
# to three groups of up to 60 entries, so the walk of the step that disables it is long. Core (1,1)
# with s = 4, and core (0,0), whose node is the root's, with s = 5.
ENABLE_BEHIND_KNOBS := +scenario=enable_while_behind +ratio=1_1 +mesh_ps=1700 +host_ps=1760 +stall_percent=0 \
	+lag_ratio=4.0 +gen_axons=72 +gen_list_percent=100 +gen_share_percent=0 +gen_groups_max=3 +gen_entries_max=60
top_enable_while_behind_s4_ARGS := $(ENABLE_BEHIND_KNOBS) +lag_core=3 +lag_first_step=4
top_enable_while_behind_s4_SEED := 71
top_enable_while_behind_s5_ARGS := $(ENABLE_BEHIND_KNOBS) +lag_core=0 +lag_first_step=5
top_enable_while_behind_s5_SEED := 74

# Every core disabled in runs of 6 steps: at 1:3 to 1:4 mostly back to back, and at 1:2 with every
# core's step read after each run
DISABLED_RUNS_KNOBS := +scenario=disabled_runs +ratio=1_1 +mesh_ps=1700 +host_ps=1760 +stall_percent=0 \
	+gen_axons=32 +lag_runs=12
top_disabled_runs_1_3_1_4_ARGS := $(DISABLED_RUNS_KNOBS) +lag_ratio_min=3.0 +lag_ratio_max=4.0 +lag_check_every=3
top_disabled_runs_1_3_1_4_SEED := 72
top_disabled_runs_1_2_ARGS     := $(DISABLED_RUNS_KNOBS) +lag_ratio_min=2.0 +lag_ratio_max=2.0 +lag_check_every=1
top_disabled_runs_1_2_SEED     := 73

# Registration on the top-level testbench, deferred because top.tests.mk may be read later
TESTS += $(DISABLED_RELEASE_TOP_TESTS)
$(foreach test,$(DISABLED_RELEASE_TOP_TESTS),$(eval $(test)_FILES = $$(TOP_TB_FILES))$(eval $(test)_TOP = $$(TOP_TB_TOP)))
$(foreach test,$(DISABLED_RELEASE_TOP_TESTS),$(eval $(test)_TIMEOUT ?= $$(TOP_TIMEOUT)))
