# Learning engine tests: the learning engine with the synapse engine, the testbench playing the lanes

# Random lists in every format and order, random traces, rule and reward: the swept memory and pre traces
TESTS += learn_sweep
learn_sweep_FILES := dv/core/learn_sweep/tb_learn_sweep.f
learn_sweep_TOP   := tb_learn_sweep
learn_sweep_SEED  := 1

TESTS += learn_sweep_seed2
learn_sweep_seed2_FILES := dv/core/learn_sweep/tb_learn_sweep.f
learn_sweep_seed2_TOP   := tb_learn_sweep
learn_sweep_seed2_SEED  := 2

# Histories marked by three integrate walks, read back, then swept, in two rounds of new memory
TESTS += learn_history
learn_history_FILES := dv/core/learn_sweep/tb_learn_sweep.f
learn_history_TOP   := tb_learn_sweep
learn_history_ARGS  := +history +rounds=2
learn_history_SEED  := 3

# Full synapse memory as in the synapse benchmark, E = 8: the sweep's cycle count and entry rate
TESTS += learn_sweep_bench
learn_sweep_bench_FILES := dv/core/learn_sweep/tb_learn_sweep.f
learn_sweep_bench_TOP   := tb_learn_sweep
learn_sweep_bench_ARGS  := +full
learn_sweep_bench_SEED  := 1

# Lists that share bits: axons with the same list and lists starting inside others, swept in axon order
TESTS += learn_overlap
learn_overlap_FILES := dv/core/learn_sweep/tb_learn_sweep.f
learn_overlap_TOP   := tb_learn_sweep
learn_overlap_ARGS  := +overlap
learn_overlap_SEED  := 4

# The core testbench on the learning build with learning off: it must match the inference model
TESTS += core_learning_off
core_learning_off_FILES  := dv/core/core/tb_core.f
core_learning_off_TOP    := tb_core
core_learning_off_PARAMS := LEARNING=1
core_learning_off_ARGS   := +steps=20 +stall=30
core_learning_off_SEED   := 5

# No lists at all: every pre trace is still rewritten, and the walk alone sets the sweep's length
TESTS += learn_sweep_empty
learn_sweep_empty_FILES := dv/core/learn_sweep/tb_learn_sweep.f
learn_sweep_empty_TOP   := tb_learn_sweep
learn_sweep_empty_ARGS  := +empty
learn_sweep_empty_SEED  := 6
