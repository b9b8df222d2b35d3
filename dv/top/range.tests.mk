# Range sweeps and corner cases at the top level
# A test names its scenario in tests_range.svh with +scenario=NAME in its ARGS.
RANGE_TOP_TESTS :=

# Random networks with the formats, payloads, decays and profiles at their limits
RANGE_TOP_TESTS += top_ratio_1_2 top_range_formats top_range_decay
top_ratio_1_2_ARGS     := +ratio=1_2 +steps=4
top_ratio_1_2_SEED     := 10
top_range_formats_ARGS := +ratio=1_1 +steps=4 +gen_axons=128 +gen_beats_per_step=48 +gen_edge_payload_percent=30 \
	+gen_reserved_delay_percent=25 +gen_groups_max=5
top_range_formats_SEED := 11
top_range_decay_ARGS   := +ratio=2_3 +steps=4 +gen_decay_mode=3 +gen_extreme_profiles=1 +stall_burst=20 \
	+gen_threshold_max=20000
top_range_decay_SEED   := 12

# Every join field of all sixteen profiles, with every pop count and push, in both builds (scenario in
# tests_trees.svh), and the random range network with trees whose profiles draw their join fields
RANGE_TOP_TESTS += top_range_joins top_range_joins_learning top_range_tree_profiles
top_range_joins_ARGS            := +scenario=tree_joins +ratio=1_2
top_range_joins_SEED            := 61
top_range_joins_learning_ARGS   := +scenario=tree_joins +ratio=1_3
top_range_joins_learning_PARAMS := LEARNING=1
top_range_joins_learning_SEED   := 62
top_range_tree_profiles_ARGS    := +ratio=1_4 +steps=4 +gen_decay_mode=3 +gen_extreme_profiles=1 \
	+gen_threshold_max=20000 +gen_dendrites=60 +gen_dendrite_max=40 +comp_errors=none
top_range_tree_profiles_SEED    := 77

# One network at three ratios and stall patterns, with equal rasters
RANGE_TOP_TESTS += top_ratio_sweep
top_ratio_sweep_ARGS := +scenario=ratio_sweep +steps=4 +gen_axons=128
top_ratio_sweep_SEED := 13

# Directed corner cases
RANGE_TOP_TESTS += top_axon_empty top_multicast top_delay_slot top_formats top_payload_mix top_saturation_refractory top_core_reset_held
top_axon_empty_ARGS            := +scenario=axon_empty
top_multicast_ARGS             := +scenario=multicast
top_delay_slot_ARGS            := +scenario=delay_slot
top_formats_ARGS               := +scenario=formats
top_payload_mix_ARGS           := +scenario=payload_mix
top_saturation_refractory_ARGS := +scenario=saturation
top_core_reset_held_ARGS       := +scenario=core_reset

# Registration on the top-level testbench, deferred because top.tests.mk may be read later
TESTS += $(RANGE_TOP_TESTS)
$(foreach test,$(RANGE_TOP_TESTS),$(eval $(test)_FILES = $$(TOP_TB_FILES))$(eval $(test)_TOP = $$(TOP_TB_TOP)))
$(foreach test,$(RANGE_TOP_TESTS),$(eval $(test)_TIMEOUT ?= $$(TOP_TIMEOUT)))
