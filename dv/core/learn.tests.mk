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

# Histories marked by three integrate walks, read back, then swept
TESTS += learn_history
learn_history_FILES := dv/core/learn_sweep/tb_learn_sweep.f
learn_history_TOP   := tb_learn_sweep
learn_history_ARGS  := +history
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
