# One lane against the testbench's model of dendritic trees

TESTS += lif_lane_trees
lif_lane_trees_FILES := dv/core/lanes/tb_lif_lane_tree.f
lif_lane_trees_TOP   := tb_lif_lane_tree
lif_lane_trees_ARGS  := +updates=300
lif_lane_trees_SEED  := 1
