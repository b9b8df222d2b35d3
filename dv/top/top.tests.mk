# Top-level random network tests
# Every test runs the generated network of its seed through the array and compares each step with the model.
# The testbench writes the memories of a network and reads them back for the checks through the
# backdoor (dv/bind/chw_backdoor_pkg.sv), and the registers, the enables and the init command through
# the window. +backdoor=0 sends every access through the window, about six and a half core cycles a
# word, and the management tests, top_ratio_2_3 and top_learning_2_3 keep it, so the window's path
# stays covered.
TOP_TB_FILES := dv/top/tb_top.f
TOP_TB_TOP   := tb_top
TOP_TIMEOUT  := 1800

# Core to mesh clock ratios
# Four steps take every check once with the neuron state dumped after the fourth, and the final
# checks read every memory, so a longer run adds time and no kind of check. The 2:3 run keeps its
# eight steps and configures and reads back through the window, so one random network of the
# inference build takes the AXI path. The 1:1 run has low thresholds, so neurons of nearly every profile fire.
TESTS += top_ratio_1_4 top_ratio_1_3 top_ratio_2_3 top_ratio_1_1
top_ratio_1_4_ARGS := +ratio=1_4 +steps=4
top_ratio_1_3_ARGS := +ratio=1_3 +steps=4
top_ratio_2_3_ARGS := +ratio=2_3 +steps=8 +backdoor=0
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

# A mesh that is not square, with a smaller network at 1:1
TESTS += top_mesh_3x2
top_mesh_3x2_ARGS   := +ratio=1_1 +steps=4 +gen_axons=128 +gen_entries_max=12
top_mesh_3x2_PARAMS := MESH_X=3 MESH_Y=2
top_mesh_3x2_SEED   := 8
top_mesh_3x2_TIMEOUT := 1200
# A Verilator run would need a top-level build of its own for MESH_X=3 (doc/verification_plan.rst,
# Tests in one simulator)
top_mesh_3x2_SIMS := $(SIM_TAG)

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
