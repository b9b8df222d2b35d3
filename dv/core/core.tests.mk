# Core-level tests: one chw_core with the network interface and the barrier leaf played by the testbench

# Every window, directed cases and a random network over 20 steps, with a disabled step and a stop
TESTS += core
core_FILES := dv/core/core/tb_core.f
core_TOP   := tb_core
core_ARGS  := +steps=20 +stall=30
core_SEED  := 1

# Heavy backpressure on every port the testbench drives
TESTS += core_backpressure
core_backpressure_FILES := dv/core/core/tb_core.f
core_backpressure_TOP   := tb_core
core_backpressure_ARGS  := +steps=20 +stall=75 +axons=64
core_backpressure_SEED  := 2

# No stalls, long lists
TESTS += core_full_rate
core_full_rate_FILES := dv/core/core/tb_core.f
core_full_rate_TOP   := tb_core
core_full_rate_ARGS  := +steps=22 +stall=0 +axons=200 +dump_every=11
core_full_rate_SEED  := 3

# Inbox words read back whole after the init command (payload 0 where the valid bit is clear)
TESTS += core_inbox_clear
core_inbox_clear_FILES := dv/core/core/tb_core.f
core_inbox_clear_TOP   := tb_core
core_inbox_clear_ARGS  := +steps=3 +inbox_word_check
core_inbox_clear_SEED  := 4

# Mesh reset first seen one cycle before, in and one cycle after the integrate start cycle, with
# spikes in the walked buffer, and at cycles around the first event offered to the accumulators
TESTS += core_mesh_reset_integrate
core_mesh_reset_integrate_FILES := dv/core/core/tb_core.f
core_mesh_reset_integrate_TOP   := tb_core
core_mesh_reset_integrate_ARGS  := +case=mesh_reset_integrate +stall=30
core_mesh_reset_integrate_SEED  := 6

# The same cases in the learning build with learning off
TESTS += core_mesh_reset_integrate_learning
core_mesh_reset_integrate_learning_FILES  := dv/core/core/tb_core.f
core_mesh_reset_integrate_learning_TOP    := tb_core
core_mesh_reset_integrate_learning_PARAMS := LEARNING=1
core_mesh_reset_integrate_learning_ARGS   := +case=mesh_reset_integrate +stall=30
core_mesh_reset_integrate_learning_SEED   := 7

# Mesh reset seen with two spike flits in the core's input buffer, stalled behind the walk of their
# parity: they never reach the inbox, and the run after an init matches the model
TESTS += core_mesh_reset_buffer
core_mesh_reset_buffer_FILES := dv/core/core/tb_core.f
core_mesh_reset_buffer_TOP   := tb_core
core_mesh_reset_buffer_ARGS  := +case=mesh_reset_buffer +stall=30
core_mesh_reset_buffer_SEED  := 8

# Profile high words read before any write, from the flops' power-up values: spare bits read 0
TESTS += core_profile_spare
core_profile_spare_FILES := dv/core/core/tb_core.f
core_profile_spare_TOP   := tb_core
core_profile_spare_ARGS  := +case=profile_spare +stall=30
core_profile_spare_SEED  := 9

# Init commands during a run: before the release, in the same cycle as it and a few cycles to
# either side, during integrate, during update and during a discard walk, with flits of both
# parities landed and more still arriving. Every step must finish and its spike counts match
TESTS += core_init_during_run
core_init_during_run_FILES := dv/core/core/tb_core.f
core_init_during_run_TOP   := tb_core
core_init_during_run_ARGS  := +case=init_during_run +stall=30
core_init_during_run_SEED  := 9

# The same inits in the learning build with learning off
TESTS += core_init_during_run_learning
core_init_during_run_learning_FILES  := dv/core/core/tb_core.f
core_init_during_run_learning_TOP    := tb_core
core_init_during_run_learning_PARAMS := LEARNING=1
core_init_during_run_learning_ARGS   := +case=init_during_run +stall=30
core_init_during_run_learning_SEED   := 10
