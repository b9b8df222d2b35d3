# Learning build at the top level
# A test names its scenario in tests_learning.svh with +scenario=NAME in its ARGS.

# Random learning networks, one run per epoch with its own reward, the synapse memory and traces of every
# tile compared with the model after each epoch
LEARNING_TOP_TESTS := top_learning_2_3 top_learning_1_3 top_learning_3x2
# top_learning_2_3 configures and reads back through the window, the others through the backdoor
top_learning_2_3_ARGS   := +scenario=learning +ratio=2_3 +steps=9 +learn_epoch=3 +state_every=3 +gen_axons=128 +gen_entries_max=12 \
	+backdoor=0
top_learning_2_3_PARAMS := LEARNING=1
top_learning_2_3_SEED   := 21
top_learning_1_3_ARGS   := +scenario=learning +ratio=1_3 +steps=15 +learn_epoch=5 +state_every=3 +gen_axons=128 +gen_entries_max=12
top_learning_1_3_PARAMS := LEARNING=1
top_learning_1_3_SEED   := 22
top_learning_3x2_ARGS   := +scenario=learning +ratio=1_3 +steps=16 +learn_epoch=0 +state_every=2 +gen_axons=96 +gen_entries_max=12
top_learning_3x2_PARAMS := LEARNING=1 MESH_X=3 MESH_Y=2
top_learning_3x2_SEED   := 23
# A Verilator run would need a top-level build of its own for MESH_X=3
top_learning_3x2_SIMS   := $(SIM_TAG)

# A stop and a disable written while a core sweeps
LEARNING_TOP_TESTS += top_learning_stop top_learning_disable
top_learning_stop_ARGS      := +scenario=learning_stop +ratio=2_3 +steps=12 +learn_epoch=4 +gen_axons=128 +gen_entries_max=12
top_learning_stop_PARAMS    := LEARNING=1
top_learning_stop_SEED      := 24
top_learning_disable_ARGS   := +scenario=learning_disable +ratio=1_3 +steps=12 +learn_epoch=4 +gen_axons=128 +gen_entries_max=12
top_learning_disable_PARAMS := LEARNING=1
top_learning_disable_SEED   := 25

# The reward written in a sweep and the epoch length and reward written in mid-epoch, all in one run, at
# two ratios; every core must apply each value from the same epoch
LEARNING_TOP_TESTS += top_learning_midrun_1_1 top_learning_midrun_1_3
top_learning_midrun_1_1_ARGS   := +scenario=learning_midrun +ratio=1_1 +steps=10 +learn_epoch=3 +learn_epoch_next=2 \
	+gen_axons=128 +gen_entries_max=12
top_learning_midrun_1_1_PARAMS := LEARNING=1
top_learning_midrun_1_1_SEED   := 26
top_learning_midrun_1_3_ARGS   := +scenario=learning_midrun +ratio=1_3 +steps=10 +learn_epoch=3 +learn_epoch_next=2 \
	+gen_axons=128 +gen_entries_max=12
top_learning_midrun_1_3_PARAMS := LEARNING=1
top_learning_midrun_1_3_SEED   := 27

# All 4,096 pre trace words and the post traces of every core after each epoch, and the traces of the
# axons in use in mid-epoch
LEARNING_TOP_TESTS += top_learning_traces
top_learning_traces_ARGS   := +scenario=learning +ratio=1_2 +steps=4 +learn_epoch=2 +learn_split=1 \
	+learn_full_traces=1 +state_every=4 +gen_axons=128 +gen_entries_max=12
top_learning_traces_PARAMS := LEARNING=1
top_learning_traces_SEED   := 28

# The power-on reset left one domain at a time with accesses and input beats in the first cycle after
# each, then one step a run with the timing counters of each step held to their rules
LEARNING_TOP_TESTS += top_power_on
top_power_on_ARGS   := +scenario=power_on +ratio=2_3 +steps=4
top_power_on_PARAMS := LEARNING=1
top_power_on_SEED   := 29

# REG_LEARN_REWARD and REG_LEARN_EPOCH written before the end-of-step beat that closes an epoch is taken,
# at offsets across the cycles in which the root releases the next epoch, and after the release has
# reached the host, at two ratios. The model is rebuilt for each outcome, and every trial's router
# delivery sets are compared with the model as the earlier trials' matched outcomes left it.
LEARNING_TOP_TESTS += top_learning_race_1_1 top_learning_race_1_3
top_learning_race_1_1_ARGS   := +scenario=learning_race +ratio=1_1 +steps=24 +learn_epoch=2 +race_trials=7 \
	+gen_axons=128 +gen_entries_max=12
top_learning_race_1_1_PARAMS := LEARNING=1
top_learning_race_1_1_SEED   := 71
top_learning_race_1_3_ARGS   := +scenario=learning_race +ratio=1_3 +steps=24 +learn_epoch=1 +race_trials=7 \
	+gen_axons=128 +gen_entries_max=12
top_learning_race_1_3_PARAMS := LEARNING=1
top_learning_race_1_3_SEED   := 72

# The longest learning runs: the simulator's runs go to make regress, and their Verilator runs, which
# coverage counts, stay in make test. The 3x2 run has no Verilator run and goes whole.
REGRESS_PAIRS += $(SIM_TAG)/top_learning_2_3 $(SIM_TAG)/top_learning_race_1_3 $(SIM_TAG)/top_learning_race_1_1
REGRESS_TESTS += top_learning_3x2

# Registration on the top-level testbench, deferred because top.tests.mk may be read later
TESTS += $(LEARNING_TOP_TESTS)
$(foreach test,$(LEARNING_TOP_TESTS),$(eval $(test)_FILES = $$(TOP_TB_FILES))$(eval $(test)_TOP = $$(TOP_TB_TOP)))
$(foreach test,$(LEARNING_TOP_TESTS),$(eval $(test)_TIMEOUT ?= $$(TOP_TIMEOUT)))
