# Top-level random network tests
# Every test runs the generated network of its seed through the array and compares each step with the model.
TOP_TB_FILES := dv/top/tb_top.f
TOP_TB_TOP   := tb_top
TOP_TIMEOUT  := 1800

# Core to mesh clock ratios
# Four steps take every check once with the neuron state dumped after the fourth, and the final
# checks read every memory, so a longer run adds time and no kind of check. The 2:3 run keeps its
# eight steps, because the top and host mutants are killed by it. The configuration and
# the final checks take about six and a half core cycles a word, so they take most of a test's time,
# and the tests whose subject is not the ratio run at a fast one. The 1:1 run has low thresholds,
# so neurons of nearly every profile fire.
TESTS += top_ratio_1_4 top_ratio_1_3 top_ratio_2_3 top_ratio_1_1
top_ratio_1_4_ARGS := +ratio=1_4 +steps=4
top_ratio_1_3_ARGS := +ratio=1_3 +steps=4
top_ratio_2_3_ARGS := +ratio=2_3 +steps=8
top_ratio_1_1_ARGS := +ratio=1_1 +steps=4 +gen_threshold_max=6000
top_ratio_1_4_SEED := 1
top_ratio_1_3_SEED := 1
top_ratio_2_3_SEED := 1
top_ratio_1_1_SEED := 1

# Runs of several steps, with the output stream and the state checked at the end of each run
TESTS += top_multistep
top_multistep_ARGS := +ratio=2_3 +steps=8 +steps_per_run=4 +state_every=1
top_multistep_SEED := 2

# Settings at their limits
TESTS += top_decay_0 top_decay_4095 top_weight_1 top_no_stalls top_disabled
top_decay_0_ARGS    := +ratio=2_3 +steps=4 +gen_decay_mode=1
top_decay_4095_ARGS := +ratio=2_3 +steps=4 +gen_decay_mode=2
top_weight_1_ARGS   := +ratio=1_2 +steps=4 +gen_weight_w_max=1 +gen_delay_w_max=0
top_no_stalls_ARGS  := +ratio=1_1 +steps=4 +stall_percent=0
top_disabled_ARGS   := +ratio=2_3 +steps=4 +gen_disable_percent=40
top_decay_0_SEED    := 3
top_decay_4095_SEED := 4
top_weight_1_SEED   := 5
top_no_stalls_SEED  := 6
top_disabled_SEED   := 7

# A mesh that is not square, with a smaller network at 1:1, because six tiles take half as long
# again to configure and to read back as four
TESTS += top_mesh_3x2
top_mesh_3x2_ARGS   := +ratio=1_1 +steps=4 +gen_axons=128 +gen_entries_max=12
top_mesh_3x2_PARAMS := MESH_X=3 MESH_Y=2
top_mesh_3x2_SEED   := 8
top_mesh_3x2_TIMEOUT := 1200

# The learning build with learning off must match the inference build
TESTS += top_learning_off
top_learning_off_ARGS   := +ratio=1_1 +steps=4 +gen_axons=128
top_learning_off_PARAMS := LEARNING=1
top_learning_off_SEED   := 9
top_learning_off_TIMEOUT := 900

TOP_TESTS := top_ratio_1_4 top_ratio_1_3 top_ratio_2_3 top_ratio_1_1 top_multistep top_decay_0 top_decay_4095 \
	top_weight_1 top_no_stalls top_disabled top_mesh_3x2 top_learning_off
$(foreach test,$(TOP_TESTS),$(eval $(test)_FILES := $(TOP_TB_FILES)))
$(foreach test,$(TOP_TESTS),$(eval $(test)_TOP := $(TOP_TB_TOP)))
$(foreach test,$(TOP_TESTS),$(eval $(test)_TIMEOUT ?= $(TOP_TIMEOUT)))

# Top-level tests that run in the simulator alone
# The top-level testbench runs about twice as slowly in Verilator as in the simulator, and coverage
# comes from Verilator's runs alone. Every test that hits a cover point no other Verilator test hits
# runs in both. These run in the simulator only, to keep CI near its half hour:
# - the longer learning tests, whose lines the learning core's unit tests and the Verilator runs of
#   top_learning_2_3, top_power_on and top_learning_off also reach
# - the longer reset tests, whose points the Verilator reset tests also hit
# - the random networks with one setting at its limit, which take the paths of the ratio tests and
#   hit no cover point those miss
# - the 3x2 mesh, whose Verilator run would need a top-level build of its own, about 15 minutes
#   long and the last job of the run to end
# - the learning register race tests, which passed in Verilator when they were written but take
#   15 to 20 minutes there
TOP_SIMULATOR_ONLY := top_learning_1_3 top_learning_3x2 top_learning_stop top_learning_disable \
	top_learning_midrun_1_1 top_learning_midrun_1_3 top_learning_traces \
	top_learning_race_1_1 top_learning_race_1_3 \
	top_disable_mid_step top_array_reset_enable top_barrier_mgmt \
	top_multistep top_decay_0 top_decay_4095 top_weight_1 top_no_stalls top_disabled top_mesh_3x2
$(foreach test,$(TOP_SIMULATOR_ONLY),$(eval $(test)_SIMS := $$(SIM_TAG)))
