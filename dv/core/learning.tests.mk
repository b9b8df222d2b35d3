# Learning sweep at the core: one chw_core of the learning build against the reference model after every epoch

LEARN_CORE_FILES := dv/core/learn/tb_core_learn.f
LEARN_CORE_TOP   := tb_core_learn

# The worked example both ways round, the same step, rewards 0 and both signs, and the clamps of every width
TESTS += learn_stdp_pairs
learn_stdp_pairs_ARGS := +mode=pairs
learn_stdp_pairs_SEED := 1

# Lists packed into shared rows, duplicated lists and lists that start inside another one
TESTS += learn_sweep_shared_rows
learn_sweep_shared_rows_ARGS := +mode=shared_rows +epochs=4 +epoch=3
learn_sweep_shared_rows_SEED := 2

# The shortest and the longest epoch
TESTS += learn_epoch_1 learn_epoch_8
learn_epoch_1_ARGS := +mode=epoch +epoch=1 +epochs=6 +axons=80
learn_epoch_8_ARGS := +mode=epoch +epoch=8 +epochs=3 +axons=80
learn_epoch_1_SEED := 3
learn_epoch_8_SEED := 4

# Decays 0 and 255 and bumps 0 and 255, with both trace windows written and read back
TESTS += learn_decays
learn_decays_ARGS := +mode=decays +epoch=4 +epochs=2 +axons=60
learn_decays_SEED := 5

# Random lists, configuration, epoch lengths and rewards, with disabled steps in mid-epoch
TESTS += learn_random
learn_random_ARGS := +mode=random +epochs=8 +axons=150
learn_random_SEED := 6

# A management access, a mesh reset and a core reset while the sweep runs
TESTS += learn_sweep_mgmt learn_sweep_mesh_reset learn_sweep_core_reset
learn_sweep_mgmt_ARGS       := +mode=sweep_mgmt
learn_sweep_mesh_reset_ARGS := +mode=sweep_mesh_reset
learn_sweep_core_reset_ARGS := +mode=sweep_core_reset
learn_sweep_mgmt_SEED       := 7
learn_sweep_mesh_reset_SEED := 8
learn_sweep_core_reset_SEED := 9

# Profile reads that wait out the update of an epoch's last step and hold the sweep's start
TESTS += learn_sweep_hold
learn_sweep_hold_ARGS := +mode=sweep_hold +watchdog=600000
learn_sweep_hold_SEED := 10

LEARN_CORE_TESTS := learn_stdp_pairs learn_sweep_shared_rows learn_epoch_1 learn_epoch_8 learn_decays learn_random \
	learn_sweep_mgmt learn_sweep_mesh_reset learn_sweep_core_reset \
	learn_sweep_hold
$(foreach test,$(LEARN_CORE_TESTS),$(eval $(test)_FILES := $(LEARN_CORE_FILES)))
$(foreach test,$(LEARN_CORE_TESTS),$(eval $(test)_TOP := $(LEARN_CORE_TOP)))
