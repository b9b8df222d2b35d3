# One lane against the testbench's model of dendritic trees

TESTS += lif_lane_trees
lif_lane_trees_FILES := dv/core/lanes/tb_lif_lane_tree.f
lif_lane_trees_TOP   := tb_lif_lane_tree
lif_lane_trees_ARGS  := +updates=300
lif_lane_trees_SEED  := 1

# Idle cycles of 1 to 12 before 40 percent of the neurons, with the other inputs random, and
# updates back to back
TESTS += lif_lane_trees_gaps
lif_lane_trees_gaps_FILES := dv/core/lanes/tb_lif_lane_tree.f
lif_lane_trees_gaps_TOP   := tb_lif_lane_tree
lif_lane_trees_gaps_ARGS  := +updates=300 +gaps=40
lif_lane_trees_gaps_SEED  := 2

# Deep layouts that fill the stack: pops with a push at the top, drops, over-pops, leftovers,
# the ternary tree of 121 and the 94-compartment tree listed deepest first, with idle cycles
TESTS += lif_lane_trees_overflow
lif_lane_trees_overflow_FILES := dv/core/lanes/tb_lif_lane_tree.f
lif_lane_trees_overflow_TOP   := tb_lif_lane_tree
lif_lane_trees_overflow_ARGS  := +updates=300 +overflow=1 +gaps=20
lif_lane_trees_overflow_SEED  := 3
