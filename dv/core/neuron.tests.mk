# Accumulator, lane and emitter tests

# Accumulators: event stream against a sat16 array model
TESTS += dendrite_acc
dendrite_acc_FILES := dv/core/acc/tb_dendrite_acc.f
dendrite_acc_TOP   := tb_dendrite_acc
dendrite_acc_ARGS  := +stall=30
dendrite_acc_SEED  := 1

# Heavy random stalls of the synapse engine
TESTS += dendrite_acc_stalls
dendrite_acc_stalls_FILES := dv/core/acc/tb_dendrite_acc.f
dendrite_acc_stalls_TOP   := tb_dendrite_acc
dendrite_acc_stalls_ARGS  := +stall=80
dendrite_acc_stalls_SEED  := 2

# Four entries every cycle, so every stall is a bank conflict
TESTS += dendrite_acc_no_gaps
dendrite_acc_no_gaps_FILES := dv/core/acc/tb_dendrite_acc.f
dendrite_acc_no_gaps_TOP   := tb_dendrite_acc
dendrite_acc_no_gaps_ARGS  := +stall=0
dendrite_acc_no_gaps_SEED  := 3

# Lanes and emitter against the testbench LIF model, with the update cycle figure
TESTS += neuron_lanes
neuron_lanes_FILES := dv/core/lanes/tb_neuron_lanes.f
neuron_lanes_TOP   := tb_neuron_lanes
neuron_lanes_ARGS  := +ready=70 +steps=12
neuron_lanes_SEED  := 1

# One target per neuron and no backpressure, so axon table accesses wait the full bound
TESTS += spike_emitter_full_rate
spike_emitter_full_rate_FILES := dv/core/lanes/tb_neuron_lanes.f
spike_emitter_full_rate_TOP   := tb_neuron_lanes
spike_emitter_full_rate_ARGS  := +ready=100 +one_target=1 +min_wait=15 +steps=6
spike_emitter_full_rate_SEED  := 2

TESTS += spike_emitter_backpressure
spike_emitter_backpressure_FILES := dv/core/lanes/tb_neuron_lanes.f
spike_emitter_backpressure_TOP   := tb_neuron_lanes
spike_emitter_backpressure_ARGS  := +ready=15 +steps=6
spike_emitter_backpressure_SEED  := 3

# The same in the learning build, with the post traces checked and the update figure measured
TESTS += neuron_lanes_learning
neuron_lanes_learning_FILES  := dv/core/lanes/tb_neuron_lanes.f
neuron_lanes_learning_TOP    := tb_neuron_lanes
neuron_lanes_learning_ARGS   := +ready=70 +steps=16
neuron_lanes_learning_PARAMS := LEARNING=1
neuron_lanes_learning_SEED   := 1

# Dendritic trees in the lanes against the testbench's compartment model and the reference model:
# every join with pops of 0 to 3 and push, the stack errors, ternary trees and the rails
TESTS += lane_trees
lane_trees_FILES := dv/core/lanes/tb_lane_trees.f
lane_trees_TOP   := tb_lane_trees
lane_trees_ARGS  := +mode=directed
lane_trees_SEED  := 1

# Random trees, some listed against the rule or with stray pop and push bits
TESTS += lane_trees_random
lane_trees_random_FILES := dv/core/lanes/tb_lane_trees.f
lane_trees_random_TOP   := tb_lane_trees
lane_trees_random_ARGS  := +mode=random +steps=40
lane_trees_random_SEED  := 2

# The directed cases in the learning build, with the history bits and the reverse pass
TESTS += lane_trees_learning
lane_trees_learning_FILES  := dv/core/lanes/tb_lane_trees.f
lane_trees_learning_TOP    := tb_lane_trees
lane_trees_learning_ARGS   := +mode=directed
lane_trees_learning_PARAMS := LEARNING=1
lane_trees_learning_SEED   := 3

# Accumulators under the skewed bank map: management writes by neuron and slot read back by every
# lane in every update cycle, events into one bank back to back, forwarding, and lists aimed at
# the compartments of one lane taken at 3.2 events a cycle or more
TESTS += acc_skew
acc_skew_FILES := dv/core/acc/tb_acc_skew.f
acc_skew_TOP   := tb_acc_skew
acc_skew_SEED  := 1

TESTS += acc_skew_stalls
acc_skew_stalls_FILES := dv/core/acc/tb_acc_skew.f
acc_skew_stalls_TOP   := tb_acc_skew
acc_skew_stalls_ARGS  := +stall=40
acc_skew_stalls_SEED  := 2
