# Dendritic trees at the top level
# A directed test names its scenario in tests_trees.svh with +scenario=NAME in its ARGS.
TREE_TOP_TESTS :=

# Stack errors of every kind, counted per step and in total
TREE_TOP_TESTS += top_tree_errors
top_tree_errors_ARGS := +scenario=tree_errors +ratio=1_1
top_tree_errors_SEED := 63

# OR-forced spikes in both reset modes at both rails, and threshold -2^23 at the negative rail
TREE_TOP_TESTS += top_tree_or_rails
top_tree_or_rails_ARGS := +scenario=tree_or_rails +ratio=2_3
top_tree_or_rails_SEED := 64

# A dendrite learning from its soma's spikes, beside one that does not
TREE_TOP_TESTS += top_tree_learn_from_root
top_tree_learn_from_root_ARGS   := +scenario=tree_learn_from_root +ratio=1_2
top_tree_learn_from_root_PARAMS := LEARNING=1
top_tree_learn_from_root_SEED   := 65

# Update cycles with every neuron of every core in a tree, without stalls
TREE_TOP_TESTS += top_tree_figure
top_tree_figure_ARGS := +scenario=tree_figure +ratio=2_3 +stall_percent=0
top_tree_figure_SEED := 66

# Random networks with trees that keep the listing rule, no compartment error allowed
# Random shapes at 1:4, trees of up to 128 compartments at 1:1, complete ternary trees at 2:3, and the
# learning build with learn from root on a quarter of the profiles at 1:3.
TREE_TOP_TESTS += top_trees_2x2_r1_4 top_trees_2x2_r1_1 top_trees_ternary_2x2 top_trees_learning_2x2 top_trees_3x2
top_trees_2x2_r1_4_ARGS    := +ratio=1_4 +steps=4 +gen_dendrites=60 +comp_errors=none
top_trees_2x2_r1_4_SEED    := 67
top_trees_2x2_r1_1_ARGS    := +ratio=1_1 +steps=4 +gen_dendrites=90 +gen_dendrite_max=128 +gen_threshold_max=6000 \
	+comp_errors=none
top_trees_2x2_r1_1_SEED    := 68
top_trees_ternary_2x2_ARGS := +ratio=2_3 +steps=4 +gen_dendrites=100 +gen_dendrite_max=128 +gen_dendrite_shape=1 \
	+gen_threshold_max=6000 +comp_errors=none
top_trees_ternary_2x2_SEED := 69
top_trees_learning_2x2_ARGS   := +scenario=learning +ratio=1_3 +steps=6 +learn_epoch=3 +state_every=1 +gen_axons=128 \
	+gen_entries_max=12 +gen_dendrites=60 +gen_dendrite_learn_percent=50 +comp_errors=none
top_trees_learning_2x2_PARAMS := LEARNING=1
top_trees_learning_2x2_SEED   := 70
top_trees_3x2_ARGS    := +ratio=1_2 +steps=4 +gen_axons=128 +gen_entries_max=12 +gen_dendrites=60 +comp_errors=none
top_trees_3x2_PARAMS  := MESH_X=3 MESH_Y=2
top_trees_3x2_SEED    := 71
top_trees_3x2_TIMEOUT := 1200
# A Verilator run would need a top-level build of its own for MESH_X=3
top_trees_3x2_SIMS    := $(SIM_TAG)

# The generator's rule-breaking trees: a depth-ordered tree that overflows, orphan pops, and pushes
# left on the stack, the last in the learning build so that the reverse pass pops an empty stack.
# Every step's counts are compared with the model, and the last step's with the generator's walk.
TREE_TOP_TESTS += top_trees_overflow top_trees_orphan_pop top_trees_leftover_learning
top_trees_overflow_ARGS    := +ratio=1_1 +steps=3 +gen_dendrites=40 +gen_dendrite_break=1 +comp_errors=some
top_trees_overflow_SEED    := 72
top_trees_orphan_pop_ARGS  := +ratio=1_3 +steps=3 +gen_dendrites=40 +gen_dendrite_break=2 +comp_errors=some
top_trees_orphan_pop_SEED  := 73
top_trees_leftover_learning_ARGS   := +scenario=learning +ratio=1_2 +steps=4 +learn_epoch=2 +gen_axons=128 \
	+gen_entries_max=12 +gen_dendrites=40 +gen_dendrite_break=3 +gen_dendrite_learn_percent=100 +comp_errors=some
top_trees_leftover_learning_PARAMS := LEARNING=1
top_trees_leftover_learning_SEED   := 74

# Longer runs for make regress: sixteen steps of large random trees at 1:3, and the learning build
# with trees on 3x2, which runs in the simulator alone
TREE_TOP_TESTS += top_trees_soak top_trees_learning_3x2
top_trees_soak_ARGS   := +ratio=1_3 +steps=16 +steps_per_run=4 +state_every=1 +gen_dendrites=100 \
	+gen_dendrite_max=128 +comp_errors=none
top_trees_soak_SEED   := 75
top_trees_learning_3x2_ARGS   := +scenario=learning +ratio=1_3 +steps=16 +learn_epoch=4 +state_every=2 +gen_axons=96 \
	+gen_entries_max=12 +gen_dendrites=80 +comp_errors=none
top_trees_learning_3x2_PARAMS := LEARNING=1 MESH_X=3 MESH_Y=2
top_trees_learning_3x2_SEED   := 76
top_trees_learning_3x2_SIMS   := $(SIM_TAG)
REGRESS_TESTS += top_trees_soak top_trees_learning_3x2

# Registration on the top-level testbench, deferred because top.tests.mk may be read later
TESTS += $(TREE_TOP_TESTS)
$(foreach test,$(TREE_TOP_TESTS),$(eval $(test)_FILES = $$(TOP_TB_FILES))$(eval $(test)_TOP = $$(TOP_TB_TOP)))
$(foreach test,$(TREE_TOP_TESTS),$(eval $(test)_TIMEOUT ?= $$(TOP_TIMEOUT)))
