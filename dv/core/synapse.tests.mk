# Synapse engine and inbox tests

# Random lists in every format and layout, random accumulator stalls and management traffic
TESTS += syn_unpack
syn_unpack_FILES := dv/core/synapse/tb_synapse.f
syn_unpack_TOP   := tb_synapse
syn_unpack_ARGS  := +steps=40
syn_unpack_SEED  := 1

TESTS += syn_unpack_seed2
syn_unpack_seed2_FILES := dv/core/synapse/tb_synapse.f
syn_unpack_seed2_TOP   := tb_synapse
syn_unpack_seed2_ARGS  := +steps=40
syn_unpack_seed2_SEED  := 2

# Collisions, walk order, the needed count, both parities, management and init of the inbox
TESTS += syn_inbox
syn_inbox_FILES := dv/core/synapse/tb_synapse.f
syn_inbox_TOP   := tb_synapse
syn_inbox_SEED  := 1

# Full synapse SRAM, every axon spiking, into the accumulators, with the engine rate figure
TESTS += syn_bench
syn_bench_FILES := dv/core/synapse_bench/tb_synapse_bench.f
syn_bench_TOP   := tb_synapse_bench
syn_bench_SEED  := 1

# Core reset in the middle of a walk, then an access in the first cycle after reset
TESTS += syn_reset
syn_reset_FILES := dv/core/synapse/tb_synapse.f
syn_reset_TOP   := tb_synapse
syn_reset_ARGS  := +steps=6
syn_reset_SEED  := 1

# Management write into a row held in the row buffer while the engine stalls before it
TESTS += syn_row_write
syn_row_write_FILES := dv/core/synapse/tb_synapse.f
syn_row_write_TOP   := tb_synapse
syn_row_write_ARGS  := +steps=8
syn_row_write_SEED  := 1

# Every eighth axon spiking, so most lists start away from the last one (no target)
TESTS += syn_bench_sparse
syn_bench_sparse_FILES := dv/core/synapse_bench/tb_synapse_bench.f
syn_bench_sparse_TOP   := tb_synapse_bench
syn_bench_sparse_ARGS  := +stride=8
syn_bench_sparse_SEED  := 1

# Axon table reads while the walk takes the port every cycle, each waiting out the bound
TESTS += syn_mgmt_wait
syn_mgmt_wait_FILES := dv/core/synapse/tb_synapse.f
syn_mgmt_wait_TOP   := tb_synapse
syn_mgmt_wait_ARGS  := +steps=4
syn_mgmt_wait_SEED  := 1

# The benchmark with every list aimed at consecutive compartments of one lane, as at a tree
TESTS += syn_bench_trees
syn_bench_trees_FILES := dv/core/synapse_bench/tb_synapse_bench.f
syn_bench_trees_TOP   := tb_synapse_bench
syn_bench_trees_ARGS  := +trees=1
syn_bench_trees_SEED  := 1
