# Management path, resets and host interface at the top level
# A test names its scenario in tests_mgmt.svh with +scenario=NAME in its ARGS.
MGMT_TOP_TESTS :=

# Every block of the window, global registers, bursts, errors, eight in flight, requests on one
# address, and the backdoor's map of every memory against the window, in both builds
MGMT_TOP_TESTS += top_mgmt_all_memories top_mgmt_all_memories_learning
top_mgmt_all_memories_ARGS := +scenario=mgmt_all_memories +ratio=2_3 +backdoor=0
top_mgmt_all_memories_SEED := 21
top_mgmt_all_memories_TIMEOUT := 1200
top_mgmt_all_memories_learning_ARGS    := $(top_mgmt_all_memories_ARGS)
top_mgmt_all_memories_learning_PARAMS  := LEARNING=1
top_mgmt_all_memories_learning_SEED    := 21
top_mgmt_all_memories_learning_TIMEOUT := 1200

# Each domain reset alone in mid-traffic, accesses in the first cycle after it, then a clean run
MGMT_TOP_TESTS += top_core_reset_integrate top_core_reset_emit top_host_reset_reads top_host_reset_mid_step top_mesh_reset_mgmt
MGMT_TOP_TESTS += top_disable_mid_step top_array_reset_enable
top_core_reset_integrate_ARGS := +scenario=core_reset_integrate +ratio=1_3 +steps=10
top_core_reset_emit_ARGS     := +scenario=core_reset_emit +ratio=1_3 +steps=10
top_host_reset_reads_ARGS    := +scenario=host_reset_reads +ratio=2_3 +steps=6
top_host_reset_mid_step_ARGS := +scenario=host_reset_mid_step +ratio=1_3 +steps=9 +reset_phase=1
top_mesh_reset_mgmt_ARGS     := +scenario=mesh_reset_mgmt +ratio=2_3 +steps=10
top_disable_mid_step_ARGS    := +scenario=disable_mid_step +ratio=1_3 +steps=8
top_array_reset_enable_ARGS  := +scenario=array_reset_enable +ratio=1_3 +steps=12
top_core_reset_integrate_SEED := 35
top_core_reset_emit_SEED     := 22
top_host_reset_reads_SEED    := 23
top_host_reset_mid_step_SEED := 24
top_mesh_reset_mgmt_SEED     := 25
top_disable_mid_step_SEED    := 26
top_array_reset_enable_SEED  := 1

# Input gating at every clock ratio, with beats queued behind each end-of-step marker
MGMT_TOP_TESTS += top_gating_eos_1_4 top_gating_eos_1_3 top_gating_eos_1_2 top_gating_eos_2_3 top_gating_eos_1_1
top_gating_eos_1_4_ARGS := +scenario=gating_eos +ratio=1_4 +steps=10
top_gating_eos_1_3_ARGS := +scenario=gating_eos +ratio=1_3 +steps=10
top_gating_eos_1_2_ARGS := +scenario=gating_eos +ratio=1_2 +steps=10
top_gating_eos_2_3_ARGS := +scenario=gating_eos +ratio=2_3 +steps=10
top_gating_eos_1_1_ARGS := +scenario=gating_eos +ratio=1_1 +steps=10
top_gating_eos_1_4_SEED := 27
top_gating_eos_1_3_SEED := 28
top_gating_eos_1_2_SEED := 29
top_gating_eos_2_3_SEED := 30
top_gating_eos_1_1_SEED := 31

# The barrier closing with management traffic in flight
MGMT_TOP_TESTS += top_barrier_mgmt
top_barrier_mgmt_ARGS := +scenario=barrier_mgmt +ratio=1_3 +steps=6
top_barrier_mgmt_SEED := 32

# Synapse rate and update cycles of core (1,1) from its step counters, on a dense network
MGMT_TOP_TESTS += top_core_figures
top_core_figures_ARGS := +scenario=core_figures +ratio=2_3 +steps=4 +stall_percent=0
top_core_figures_SEED := 33

# Registration on the top-level testbench, deferred because top.tests.mk may be read later
TESTS += $(MGMT_TOP_TESTS)
$(foreach test,$(MGMT_TOP_TESTS),$(eval $(test)_FILES = $$(TOP_TB_FILES))$(eval $(test)_TOP = $$(TOP_TB_TOP)))
$(foreach test,$(MGMT_TOP_TESTS),$(eval $(test)_TIMEOUT ?= $$(TOP_TIMEOUT)))
